"""Puts tests/ on the import path so that benches import the model and sim helpers."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
