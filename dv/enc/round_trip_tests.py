import json
import os

import cocotb
import numpy as np

from env.desc import Descriptor
from top_tests import AMPLITUDE, bring_up


@cocotb.test()
async def test_round_trip_decode(dut):
    """The encoder's output as noiseless soft bits decodes to its transport blocks with every CRC passing."""
    with open(os.environ["BT_ROUND_TRIP"]) as handle:
        records = json.load(handle)
    assert records, "no encoded jobs to decode"
    bench = await bring_up(dut, seed=231, watchdog=3_000_000)
    tb = bench.tb
    await tb.start_ring(0)
    jobs = []
    for number, record in enumerate(records):
        g_bits = np.unpackbits(np.frombuffer(bytes.fromhex(record["output"]), dtype=np.uint8))[: record["g"]]
        soft = (AMPLITUDE * (1 - 2 * g_bits.astype(np.int16))).astype(np.int8)
        desc = Descriptor(tag=0x100 + number, bg2=record["bg2"], tbs=record["a"], g=record["g"], qm=record["qm"],
                          layers=record["layers"], rv=record["rv"], tbs_lbrm=record["tbs_lbrm"], iter_limit=8,
                          et_en=1)
        tb.allocate(desc, soft.tobytes())
        jobs.append(await bench.submit(0, desc))
    await tb.wait_jobs(jobs)
    for job, record in zip(jobs, records):
        header = tb.header(job)
        name = f"A {record['a']} bg{2 if record['bg2'] else 1} G {record['g']} Qm {record['qm']} rv {record['rv']}"
        assert header["tb_pass"] == 1 and header["tb_crc_ok"] == 1, f"{name}: {header}"
        assert header["passed"] == header["c"], f"{name}: {header['passed']} of {header['c']} blocks passed"
        assert tb.output(job) == bytes.fromhex(record["data"]), f"{name}: decoded bits differ from the transport block"
    await bench.sb.check(jobs)
