import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_PERIOD_NS = 2.5

INPUTS = (
    "fifo4_push_valid fifo4_push_data fifo4_pop_ready "
    "fifo1_push_valid fifo1_push_data fifo1_pop_ready "
    "fifo5_push_valid fifo5_push_data fifo5_pop_ready "
    "fifor_push_valid fifor_push_data fifor_pop_ready "
    "fifow_push_valid fifow_push_data fifow_pop_ready "
    "skid_in_valid skid_in_data skid_out_ready "
    "rx_in_valid rx_in_data rx_out_ready "
    "arb_request arb_advance "
    "ram1s_enable ram1s_write ram1s_address ram1s_write_data "
    "ram1t_enable ram1t_write ram1t_address ram1t_write_data "
    "ram2s_write_enable ram2s_write_address ram2s_write_data ram2s_read_enable ram2s_read_address "
    "ram2t_write_enable ram2t_write_address ram2t_write_data ram2t_read_enable ram2t_read_address "
    "regfile_ren regfile_raddr regfile_wen regfile_waddr regfile_wdata regfile_wmask "
    "sram_ce sram_we sram_addr sram_wd "
    "drain_core_idle drain_dispatch_pending drain_load_pending"
).split()


def signal(dut, prefix, name):
    return getattr(dut, f"{prefix}_{name}")


async def start(dut, test_name, reset_cycles=3):
    """Idle every input, start the clock low and hold reset; return the test's own generator."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.drain_core_enable.value = (1 << 8) - 1
    dut.rst_n.value = 0
    # the first rising edge comes half a period in, after the inputs are known
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
    for _ in range(reset_cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return random.Random(f"{cocotb.RANDOM_SEED}:{test_name}")
