#!/usr/bin/env bash
# Make the testbench's Python venv: venv.sh DIR REQUIREMENTS
# Uses the system Python 3 (python3 on PATH otherwise); pip's cache stays inside build/.
set -euo pipefail
dir=$1
req=$2
py=/usr/bin/python3
[ -x "$py" ] || py=$(command -v python3)
rm -rf "$dir"
"$py" -m venv "$dir"
export PIP_CACHE_DIR="$(pwd)/build/pip-cache"
"$dir/bin/pip" install --disable-pip-version-check -q -r "$req"
"$dir/bin/python" -c "import cocotb, pyuvm, cocotbext.axi, cocotbext.apb, pytest, systemrdl, peakrdl_cheader, peakrdl_ipxact"
