"""Clock, reset and input helpers shared by the primitive tests."""

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PERIOD_PS = 2560

HARNESS_INPUTS = [
    "ram16_en", "ram16_we", "ram16_addr", "ram16_wdata",
    "ram64_en", "ram64_we", "ram64_addr", "ram64_wdata",
    "ram1024_en", "ram1024_we", "ram1024_addr", "ram1024_wdata",
    "ram2560_en", "ram2560_we", "ram2560_addr", "ram2560_wdata",
    "ram4096_en", "ram4096_we", "ram4096_addr", "ram4096_wdata",
    "regfile64_we", "regfile64_waddr", "regfile64_wdata", "regfile64_re", "regfile64_raddr",
    "regfile16_we", "regfile16_waddr", "regfile16_wdata", "regfile16_re", "regfile16_raddr",
    "enc_data", "dec_code",
    "fifo4_s_valid", "fifo4_s_data", "fifo4_m_ready",
    "fifo5_s_valid", "fifo5_s_data", "fifo5_m_ready",
    "fifo1_s_valid", "fifo1_s_data", "fifo1_m_ready",
    "skid_s_valid", "skid_s_data", "skid_m_ready",
    "mul_in_valid", "mul_a", "mul_b",
    "axis_tvalid", "axis_tready", "axis_tdata", "axis_tkeep", "axis_tlast",
    "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
    "apb_pstrb", "apb_pprot", "apb_pready", "apb_prdata", "apb_pslverr",
]


async def start_harness(dut, reset_cycles=4):
    """Zero every input, start the clock and release reset on a falling edge."""
    for name in HARNESS_INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
    await ClockCycles(dut.clk, reset_cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
