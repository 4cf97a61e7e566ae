import cocotb
from cocotb.triggers import RisingEdge

from harq_pack_bench import NCB_MAX, Block, PackBench, check_reference


async def start(dut, seed, **kwargs):
    check_reference()
    bench = PackBench(dut, seed, **kwargs)
    await bench.reset()
    return bench


@cocotb.test()
async def every_format_and_scale(dut):
    """Random values with every rounding half and saturation edge, each format at every scale."""
    bench = await start(dut, seed=1)
    rng = bench.rng
    blocks = []
    for fmt in (0, 1, 2):
        for scale in range(5):
            blocks.append(Block(rng, fmt, scale, rng.randint(1_000, 4_000), special=0.5))
    # format 0 takes any scale field as 0
    blocks.append(Block(rng, 0, 7, 2_000, special=0.5))
    await bench.run(blocks)


@cocotb.test()
async def ncb_not_a_unit_multiple(dut):
    """Ncb = 1,400 in every format and scale, and a last unit of one to four groups."""
    bench = await start(dut, seed=2, in_gap=0.2, out_gap=0.2)
    rng = bench.rng
    blocks = [Block(rng, fmt, scale, 1_400) for fmt in (0, 1, 2) for scale in range(5)]
    for fmt in (1, 2):
        for ncb in (1, 63, 64, 65, 128, 129, 192, 193, 255, 256, 257, 25_000):
            blocks.append(Block(rng, fmt, rng.randrange(5), ncb))
    await bench.run(blocks)


@cocotb.test()
async def back_to_back_formats(dut):
    """Blocks of random formats, scales and sizes, each started as soon as the gearbox is idle."""
    bench = await start(dut, seed=3)
    rng = bench.rng
    blocks = []
    previous = None
    for _ in range(40):
        fmt = rng.choice([value for value in (0, 1, 2) if value != previous])
        previous = fmt
        blocks.append(Block(rng, fmt, rng.randrange(5), rng.randint(1, 3_000)))
    await bench.run(blocks)


@cocotb.test()
async def random_backpressure(dut):
    """Random gaps on the read-out and on the storage beats, at three rates."""
    bench = await start(dut, seed=4)
    rng = bench.rng
    for gap in (0.1, 0.5, 0.8):
        bench.in_gap = bench.out_gap = gap
        bench.stalls = 0
        blocks = [Block(rng, rng.randrange(3), rng.randrange(5), rng.randint(1, 2_500)) for _ in range(12)]
        await bench.run(blocks)
        cocotb.log.info(f"gaps {gap}: {bench.stalls} read-out beats held by the gearbox")


@cocotb.test()
async def throughput(dut):
    """Largest blocks with no backpressure: a read-out beat is taken every cycle, every format."""
    bench = await start(dut, seed=7)
    rng = bench.rng
    for fmt in (0, 1, 2):
        block = Block(rng, fmt, 2, NCB_MAX)
        await bench.run([block])
        span = block.in_cycles[-1] - block.in_cycles[0] + 1
        cocotb.log.info(f"format {fmt}: {block.ncb * 1.0 / span:.2f} positions a cycle taken, "
                        f"{block.rate():.2f} positions a cycle from first group to last beat, "
                        f"{len(block.beats)} beats in {block.out_cycles[-1] - block.out_cycles[0] + 1} cycles")
        assert span == block.groups, f"format {fmt}: {block.groups} groups took {span} cycles"
        assert block.rate() >= 63.0, f"format {fmt}: {block.rate():.2f} positions a cycle"
    assert bench.stalls == 0, f"{bench.stalls} read-out beats held with the output ready"


@cocotb.test()
async def reset_mid_block(dut):
    """A reset while a block streams and beats wait leaves the gearbox clean for the next block."""
    bench = await start(dut, seed=8, out_gap=0.5)
    rng = bench.rng
    for fmt in (1, 2, 0):
        collector = cocotb.start_soon(bench.collect())
        await bench.drive([Block(rng, fmt, 1, 3_000)], stop_after=rng.randint(5, 30))
        for _ in range(rng.randint(0, 3)):
            await RisingEdge(dut.clk)
        collector.cancel()
        assert not int(dut.idle.value), "gearbox idle with a block half streamed"
        bench.pending.clear()
        await bench.reset()
        await bench.run([Block(rng, rng.randrange(3), rng.randrange(5), rng.randint(1, 2_000))])
