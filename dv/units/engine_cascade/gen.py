#!/usr/bin/env python3
"""Vectors for tb_engine_cascade: PRBs with a pivot cascade. Usage: gen.py BUILD_DIR"""

import importlib.util
import os

ENGINE_GEN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "engine", "gen.py")

spec = importlib.util.spec_from_file_location("engine_gen", ENGINE_GEN)
engine_gen = importlib.util.module_from_spec(spec)
spec.loader.exec_module(engine_gen)

if __name__ == "__main__":
    engine_gen.cascade_main()
