import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.constants import AxiResp

from kyl_model import block
from kyl_model.block import SCHED_WORD0_RESET, sched_word1
from kyl_model.nand import Fault

import codes
from bench import RING_BASE, Bench
from test_top_sched import ALL_CLASSES, reads_in, stall_elections

# hard cores take every class, the soft cores none
HARD_ONLY = [0xF] * 6 + [0, 0]


def eligible_soft(bench, job_id):
    try:
        return bool(bench.dut.soft_eligible.value.to_unsigned() >> job_id & 1)
    except (AttributeError, ValueError):
        return False


@cocotb.test()
async def test_abort_waiting_jobs(dut):
    """Aborts of jobs that wait for a hard core with every class mask clear, and of jobs that
    wait for a soft core after a failed hard decode; each completes aborted at once."""
    bench = Bench(dut, seed=611, max_cycles=300_000, cpl_ready=1.0)
    await bench.start()
    tiny = codes.get_profile("tiny")
    mid = codes.get_profile("mid")
    await bench.setup({0: tiny, 1: mid})

    # ready jobs of every class
    await stall_elections(bench)
    waiting = list(range(0, 8))
    for job in waiting:
        bench.submit(job, bench.new_page(tiny, rber=0.002), job_class=job % 4)
    await reads_in(bench, waiting)
    await bench.cycles(100)
    if bench.completions:
        bench.error(f"{len(bench.completions)} jobs completed with every class mask clear")
    for job in waiting[::2]:
        await bench.write(block.REG_ABORT, job)
    # the model decodes a read when it arrives, but no core took these jobs before their abort
    bench.model.counters["hard_decodes"][0] -= len(waiting[::2])
    await bench.cycles(200)
    aborted = [job.id for _, job in bench.completions]
    if sorted(aborted) != waiting[::2]:
        bench.error(f"jobs {sorted(aborted)} completed after aborts of {waiting[::2]} while "
                    f"every mask was clear")

    # soft-ready jobs, held off the soft cores by their masks
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(HARD_ONLY))
    failing = list(range(20, 26))
    for job in failing:
        bench.submit(job, bench.new_page(mid, rber=0.08), profile=1, job_class=job % 4,
                      iter_budget=1)
    if bench.soft_cores:
        await bench.wait_for(lambda: all(eligible_soft(bench, job) for job in failing), 60_000,
                             "the failed hard decodes to wait for a soft core")
        for job in failing[::2]:
            await bench.write(block.REG_ABORT, job)
        await bench.cycles(200)
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1(ALL_CLASSES))
    await bench.finish()
    statuses = {job.id: job.completion["status"] for _, job in bench.completions}
    late = [job for job in waiting[::2] + failing[::2] if statuses.get(job) != block.STATUS_ABORTED]
    if late:
        bench.error(f"aborted waiting jobs {late} completed other than aborted")
    bench.assert_clean()


@cocotb.test()
async def test_profile_without_user_data(dut):
    """A profile with no user data and no metadata: every job completes ok without a data write."""
    bench = Bench(dut, seed=612, max_cycles=200_000)
    await bench.start()
    empty = codes.get_profile("tiny").copy()
    empty.user_bytes = 0
    empty.meta_bytes = 0
    await bench.setup({0: empty})
    jobs = [bench.submit(job, bench.new_page(empty, rber=0.002)) for job in range(12)]
    await bench.wait_subs(jobs)
    await bench.finish()


@cocotb.test()
async def test_ring_error_beside_long_outputs(dut):
    """A ring write error among completions of long and short outputs, with stalls on every write
    channel, so that later ring writes queue behind data bursts; the ring stops and no job
    completes twice."""
    bench = Bench(dut, seed=613, max_cycles=300_000, cpl_ready=1.0)
    await bench.start()
    tiny = codes.get_profile("tiny")
    production = codes.get_profile("production")
    await bench.setup({0: tiny, 1: production}, ring=True, ring_size=16)
    bench.set_axi_pause(0.85)
    bench.error_response(RING_BASE + 1 * 64, RING_BASE + 2 * 64, AxiResp.SLVERR)
    for job in range(16):
        if job % 2:
            bench.submit(job, bench.new_page(production), profile=1)
        else:
            bench.submit(job, bench.new_page(tiny, rber=0.002))
    await bench.drain()
    await bench.read(block.REG_RING_STATUS)
    await bench.read(block.REG_ERR_STATUS)
    await bench.finish()


@cocotb.test()
async def test_soft_attempt_read_error_with_sensings_open(dut):
    """A failed sensing of the soft attempt while its other two packets are held: the job
    completes with a read error at once, and the slots of the held packets stay out of the free
    count until those packets end."""
    bench = Bench(dut, seed=614, max_cycles=200_000)
    await bench.start()
    if not bench.soft_cores:
        bench.error("the build has no soft pool")
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})

    def faults(request):
        if request["job"] != 5:
            return []
        return [Fault("fail", 1)] if request["sense_idx"] == 0 else [Fault("hold")]
    bench.seq_model.fault_for = faults
    bench.submit(5, bench.new_page(profile, rber=0.002), start_step=block.STEP_SOFT)
    await bench.wait_for(lambda: len(bench.seq_model.requests) == 3, 20_000,
                         "the three sensings of job 5")
    await bench.cycles(2000)
    if not bench.completions:
        bench.error("job 5 had not completed 2,000 cycles after its failed sensing")
    await bench.read(block.REG_SLOT_STATUS)
    bench.seq_model.fault_for = lambda request: []
    bench.seq_model.release()
    await bench.finish()


async def back_to_back_writes(bench, writes):
    """APB writes driven at the pins, each setup phase in the cycle after the previous access
    completed."""
    dut = bench.dut
    async with bench.apb_lock:
        before = len(bench.apb_log)
        for address, data in writes:
            bench.apb_expect.append(dict(write=True, addr=address, data=data, expect=None,
                                         live_ids=None, strobe=-1))
        for number, (address, data) in enumerate(writes):
            dut.apb_paddr.value = address
            dut.apb_pwdata.value = data
            dut.apb_pwrite.value = 1
            dut.apb_pstrb.value = 0xF
            dut.apb_pprot.value = 0
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            for _ in range(8):
                await RisingEdge(dut.clk)
                if len(bench.apb_log) > before + number:
                    break
            else:
                bench.error(f"APB write {address:#05x} never completed")
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0


@cocotb.test()
async def test_commit_right_after_table_store(dut):
    """A commit whose setup phase follows at once the table store it makes current."""
    bench = Bench(dut, seed=615, max_cycles=100_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    bank = 1 - bench.model.tables[block.TABLE_LLR].current
    await bench.write(block.REG_TBL_ADDR, (block.TABLE_LLR << 16) | (bank << 12) | 5)
    await bench.write(block.REG_TBL_DATA0, 0x12345678)
    await bench.write(block.REG_TBL_DATA1, 0x0)
    await back_to_back_writes(bench, [(block.REG_TBL_DATA2, 0), (block.REG_COMMIT,
                                                                  block.TABLE_LLR)])
    await bench.read(block.REG_BANK_STATUS)
    await bench.write(block.REG_TBL_ADDR, (block.TABLE_LLR << 16) | (bank << 12) | 5)
    await bench.read(block.REG_TBL_DATA0)
    jobs = [bench.submit(job, bench.new_page(profile, rber=0.002)) for job in range(4)]
    await bench.wait_subs(jobs)
    await bench.finish()


@cocotb.test()
async def test_miscorrection_count_saturates(dut):
    """A page stored with a wrong CRC read over a retry list of 15 offsets: every hard and soft
    decode ends with a zero syndrome and a bad CRC, so the miscorrection count passes 15."""
    bench = Bench(dut, seed=616, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile}, retry={1: list(range(1, 16))})
    page = bench.new_page(profile, payload_crc=0x5A5A5A5A)
    await bench.wait_subs([bench.submit(9, page, retry_list=1)])
    await bench.finish()
    bench.expect_cover("zero syndrome with a bad CRC")
    bench.assert_clean()
