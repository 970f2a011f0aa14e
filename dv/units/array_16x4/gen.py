#!/usr/bin/env python3
"""Vectors for tb_array_16x4: the array's jobs at 16 antennas and up to 4 layers. Usage: gen.py BUILD_DIR"""

import importlib.util
import os

ARRAY_GEN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "array", "gen.py")

spec = importlib.util.spec_from_file_location("array_gen", ARRAY_GEN)
array_gen = importlib.util.module_from_spec(spec)
spec.loader.exec_module(array_gen)

if __name__ == "__main__":
    array_gen.main(num_ant=16, max_layers=4)
