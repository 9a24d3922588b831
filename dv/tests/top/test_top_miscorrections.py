import cocotb
from cocotbext.axi.constants import AxiResp

from kyl_model import block

import codes
from bench import BUF_BASE, BUF_STRIDE, Bench

REG_CNT_MISCORRECTIONS = next(a for a, name in block.COUNTERS.items() if name == "miscorrections")
BAD_CRC = 0x0BADC0DE
REREAD_OFFSET = 10

# the writes of a job in order: the hard and one-sense outputs of step 0, then the re-read's
PASSES = ((0, block.DECODER_HARD), (0, block.DECODER_SOFT), (1, block.DECODER_HARD))
# failing pass of each job, and the miscorrections of its completion by the recovery ladder's rule
JOBS = ((1, 0, 1), (2, 1, 2), (3, 2, 2))
TOTAL_MISCORRECTIONS = 5


async def miscorrected_write_errors(dut, seed, resp, later_burst):
    """Three jobs one after another, each read at step 0 as a valid codeword with a wrong CRC and
    at step 1 as the right one. One data write of the first job's hard output, of the second job's
    one-sense output and of the third job's re-read output gets an error response."""
    bench = Bench(dut, seed=seed, max_cycles=60_000)
    await bench.start()
    if not bench.soft_cores:
        bench.error("the one-sense decodes of this test need the soft pool")
    profile = codes.get_profile("mid")
    await bench.setup({0: profile}, retry={1: [REREAD_OFFSET]})

    for job_id, failing_pass, miscorrections in JOBS:
        page = bench.new_page(profile, payload_crc=BAD_CRC)
        stored = bench.pages[page]
        stored.reads[(REREAD_OFFSET, 0)] = codes.encode(profile, stored.user, stored.meta)
        fields = dict(retry_list=1)
        if later_burst:
            # the output crosses a 4 KB boundary two beats in, so it goes out as two bursts
            fields["buf_addr"] = BUF_BASE + job_id * BUF_STRIDE + 0x1000 - 2 * 64
        sub = bench.submit(job_id, page, **fields)
        beat = sub["buf_addr"] + (2 * 64 if later_burst else 0)
        bench.error_response(beat, beat + 64, resp, skip=failing_pass)
        await bench.wait_subs([sub], limit=20_000)

        job = next(job for _, job in bench.completions if job.id == job_id)
        failed = [(o.step, o.decoder) for o in job.outputs if o.dma_error]
        if failed != [PASSES[failing_pass]]:
            bench.error(f"job {job_id}: write errors on the outputs {failed}, expected on "
                        f"{PASSES[failing_pass]}")
        expected = (job.expected["status"].exact, job.expected["miscorrections"].exact)
        if expected != (block.STATUS_DMA_ERROR, miscorrections):
            bench.error(f"job {job_id}: the model expects status {expected[0]} and "
                        f"{expected[1]} miscorrections, the rule gives "
                        f"{block.STATUS_DMA_ERROR} and {miscorrections}")

    if bench.model.counters["miscorrections"] != [TOTAL_MISCORRECTIONS] * 2:
        bench.error(f"the model counts {bench.model.counters['miscorrections']} miscorrections, "
                    f"the rule gives {TOTAL_MISCORRECTIONS}")
    await bench.read(REG_CNT_MISCORRECTIONS)
    bench.expect_cover("zero syndrome with a bad CRC", "status DMA error")
    if later_burst:
        bench.expect_cover("write error after the first burst")
    await bench.finish()


@cocotb.test()
async def test_miscorrection_with_write_error(dut):
    """SLVERR on the first burst of the failing output."""
    await miscorrected_write_errors(dut, 781, AxiResp.SLVERR, later_burst=False)


@cocotb.test()
async def test_miscorrection_with_decode_error(dut):
    """DECERR on the first burst of the failing output."""
    await miscorrected_write_errors(dut, 782, AxiResp.DECERR, later_burst=False)


@cocotb.test()
async def test_miscorrection_with_later_burst_error(dut):
    """SLVERR on the second burst of an output split at a 4 KB boundary."""
    await miscorrected_write_errors(dut, 783, AxiResp.SLVERR, later_burst=True)
