from pathlib import Path

from env.unit_bench import run_unit_bench

HERE = Path(__file__).resolve().parent


def test_disp():
    run_unit_bench("disp", HERE, 14)
