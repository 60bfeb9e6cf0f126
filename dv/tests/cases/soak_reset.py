"""Mixed-traffic soak with resets."""

import importlib.util
import os

SEED = 401
RESETS = 6
LONG = True

# Share the soak generator, with resets placed at random points of the run
_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "soak_mix.py")
_spec = importlib.util.spec_from_file_location("soak_mix_shared", _path)
_soak = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_soak)
FRAMES = _soak.FRAMES


def build(test):
    _soak.RESETS = RESETS
    _soak.build(test)


def check(test, run):
    _soak.RESETS = RESETS
    _soak.check(test, run)
