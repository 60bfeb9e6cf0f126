"""Snapshots in cycles with counter strobes, with every pair of each multiple sent."""

import importlib.util
import os

# Load the HIGHEST case and play it under ALL_PAIRS
_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "meet_snapshot_strobes.py")
_spec = importlib.util.spec_from_file_location("coin_case_meet_snapshot_strobes_base", _path)
_base = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_base)
_base.POLICY = 1

SEED = _base.SEED
build = _base.build
check = _base.check
