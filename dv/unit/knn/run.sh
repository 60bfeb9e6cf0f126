#!/usr/bin/env bash
# K-nearest selector unit test
set -euo pipefail
exec python3 "$(dirname "$0")/run.py" "$@"
