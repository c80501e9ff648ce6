import cocotb

from backtb import skip, pack_array
from vymodel import regs
from ctrl.test_ctrl import N_LANES, setup


# Run by the long suite only: 65,540 clocks of lane errors.
@cocotb.test()
async def lane_counter_saturates(dut):
    """A 16-bit lane counter holds at 65,535."""
    bench = await setup(dut)
    verdicts = [6] * N_LANES
    dut.link_stats_i.value = (1 << (3 * N_LANES)) | pack_array(verdicts, 3)
    await skip(dut, 65540)
    dut.link_stats_i.value = 0
    await skip(dut, 4)
    for lane in range(N_LANES):
        bench.model.count(regs.lane_err(lane, 4), 65540)
        await bench.read_check(regs.lane_err(lane, 4))
    bench.fail.done()
