#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# DWCONV stimulus at the layout lane count
# ============================================================================
"""Runs the vector_dwconv test's generator for a unit of eight lanes."""

import os
import runpy
import sys

LAYOUT_LANES = 8

if __name__ == "__main__":
    sys.argv += ["--lanes", str(LAYOUT_LANES)]
    runpy.run_path(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "vector_dwconv",
                                "gen_vectors.py"), run_name="__main__")
