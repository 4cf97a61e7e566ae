"""The committed layer order and bt_order_pkg, rebuilt and checked by their generator."""

import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]


def test_order_table_check():
    result = subprocess.run([sys.executable, str(REPO / "gen" / "order_table.py"), "--check"],
                            capture_output=True, text=True, timeout=600)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr
    assert "BG1" in result.stdout and "BG2" in result.stdout, "the check reported no base graph"
