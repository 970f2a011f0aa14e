#!/usr/bin/env python3
"""Vectors for tb_sic_l4: the sic's jobs at 1 to 4 layers. Usage: gen.py BUILD_DIR"""

import importlib.util
import os

SIC_GEN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "sic", "gen.py")

spec = importlib.util.spec_from_file_location("sic_gen", SIC_GEN)
sic_gen = importlib.util.module_from_spec(spec)
spec.loader.exec_module(sic_gen)

if __name__ == "__main__":
    sic_gen.main(max_layers=4)
