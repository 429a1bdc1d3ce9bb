#!/usr/bin/env python3
"""acf_mem vectors: the soft loader's cases, whose groups and staging words the packers must match."""

import pathlib
import runpy

if __name__ == "__main__":
    runpy.run_path(str(pathlib.Path(__file__).resolve().parents[1] / "soft" / "gen_vectors.py"), run_name="__main__")
