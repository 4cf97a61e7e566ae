from cocotb.triggers import FallingEdge, RisingEdge


def drive_setup(dut, write, address, data=0):
    """Drives an APB setup phase on the apb_ pins by hand, past the bench's APB master."""
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF


def release(dut):
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0


async def access(dut, write, address, data=0):
    """One APB access from a setup phase in this cycle; returns PREADY and PSLVERR as text, and PRDATA."""
    drive_setup(dut, write, address, data)
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    ready, error, data = str(dut.apb_pready.value), str(dut.apb_pslverr.value), int(dut.apb_prdata.value)
    await RisingEdge(dut.clk)
    release(dut)
    return ready, error, data


async def apb_access_after_reset(bench, address, write=None):
    """Releases reset and starts an APB access in the same cycle, so its setup phase is the first cycle."""
    dut = bench.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    ready, error, data = await access(dut, write is not None, address, write or 0)
    return ready == "1" and error == "0", data


async def transfer(dut, write, address, data=0, limit=5_000):
    """One APB transfer from a setup phase in this cycle, held in its access phase while PREADY is low.

    Returns the wait states, PSLVERR and PRDATA. The pins are released on return, so a transfer
    started at once follows with no idle cycle.
    """
    drive_setup(dut, write, address, data)
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await FallingEdge(dut.clk)
        if str(dut.apb_pready.value) == "1":
            break
        waits += 1
        assert waits < limit, f"APB transfer to {address:#x} held for {waits} cycles"
        await RisingEdge(dut.clk)
    error, value = str(dut.apb_pslverr.value) == "1", int(dut.apb_prdata.value)
    await RisingEdge(dut.clk)
    release(dut)
    return waits, error, value
