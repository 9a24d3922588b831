import cocotb

from kyl_model import block, profile_gen
from kyl_model.block import DECODER_HARD, SCHED_WORD0_RESET, STATUS_ABORTED, sched_word1

import codes
from bench import Bench

# small codes whose CRC input ends 12 and 24 bytes short of a beat
PADDED_PROFILES = [
    dict(z=64, mb=4, nb=12, kb=8, user_bytes=40, meta_bytes=12, seed=21),
    dict(z=64, mb=4, nb=12, kb=8, user_bytes=24, meta_bytes=16, seed=22),
]


@cocotb.test()
async def test_short_mixed(dut):
    """Jobs of every class on a small and the production profile, one rejected, one that needs a
    re-read, with the ring on and a scheduling table loaded, under a watchdog short enough that a
    hang costs little."""
    bench = Bench(dut, seed=901, max_cycles=15_000)
    await bench.start()
    small = codes.get_profile("tiny")
    large = codes.get_profile("production")
    await bench.setup({0: small, 1: large}, retry={1: [10, 20]}, ring=True, ring_size=16)
    await bench.load_sched(SCHED_WORD0_RESET, sched_word1([0xF] * 8))

    ids = bench.rng.sample(range(128), 12)
    for number, job in enumerate(ids[:9]):
        profile = large if number % 4 == 1 else small
        bench.submit(job, bench.new_page(profile, rber=0.002 if profile is small else 0.0),
                     profile=0 if profile is small else 1, job_class=number % 4)
    bench.submit(ids[9], bench.new_page(small), iter_budget=0)
    bench.submit(ids[10], bench.new_page(small, rber={0: 0.2, 10: 0.0}), retry_list=1)
    bench.submit(ids[11], bench.new_page(small, rber=0.004), job_class=0)
    await bench.finish()
    if len(bench.completions) != 12:
        bench.error(f"{len(bench.completions)} completions for 12 jobs")
    bench.assert_clean()


@cocotb.test()
async def test_reset_between_jobs(dut):
    """A reset with the block idle after a job leaves no trace in the post-decode check of the
    jobs that follow."""
    bench = Bench(dut, seed=902, max_cycles=20_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    for round_number in range(3):
        await bench.setup({0: profile})
        for job in range(2):
            bench.submit(job, bench.new_page(profile, rber=0.002))
        await bench.drain()
        await bench.cycles(20 * round_number)
        await bench.reset(cycles=3 + round_number)
    await bench.setup({0: profile})
    for job in range(3):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.finish()
    if len(bench.completions) != 9:
        bench.error(f"{len(bench.completions)} completions for 9 jobs")
    bench.assert_clean()


@cocotb.test()
async def test_crc_padding(dut):
    """Codes whose user data and metadata end 12 and 24 bytes short of a whole beat, clean,
    corrected and with a bad CRC."""
    bench = Bench(dut, seed=903, max_cycles=15_000)
    await bench.start()
    profiles = {}
    for index, spec in enumerate(PADDED_PROFILES):
        profiles[index] = profile_gen.make_profile(
            f"padded_{index}", weights=[3] * spec["kb"], command="dv/tests/top/test_top_short.py",
            **spec, **codes.SMALL_DECODER)
    await bench.setup(profiles)
    job = 0
    for index, profile in profiles.items():
        for rber in (0.0, 0.002, 0.004):
            bench.submit(job, bench.new_page(profile, rber=rber), profile=index)
            job += 1
        bench.submit(job, bench.new_page(profile, payload_crc=0x600DF00D), profile=index)
        job += 1
    await bench.finish()
    bench.assert_clean()


@cocotb.test()
async def test_abort_waiting_for_soft_core(dut):
    """Jobs whose hard decode failed wait with both soft cores offline and are aborted there.
    Each completion describes the hard decode, which was the job's last."""
    bench = Bench(dut, seed=904, max_cycles=20_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await bench.write(block.REG_CORE_ENABLE, 0x3F)
    ids = [3, 40, 77, 126]
    subs = [bench.submit(job, bench.new_page(profile, rber=0.06), job_class=job & 3)
            for job in ids]

    def read_in(job):
        live = bench.model.jobs.get(job)
        return live is not None and live.steps and live.steps[-1].read_in_cycle is not None
    await bench.wait_for(lambda: all(read_in(job) for job in ids), 5_000, "the reads of the jobs")
    decodes = {job: bench.model.jobs[job].steps[-1].decode for job in ids}

    # every hard decode has ended long before this
    await bench.cycles(2_000)
    for job in ids:
        await bench.write(block.REG_ABORT, job)
    await bench.wait_subs(subs, 2_000)
    for _, job in bench.completions:
        if job.id not in decodes or decodes[job.id].success:
            continue
        seen = job.completion
        wanted = dict(status=STATUS_ABORTED, decoder=DECODER_HARD,
                      iterations=int(decodes[job.id].sweeps),
                      syndrome_weight=int(decodes[job.id].syndrome_weight))
        for name, value in wanted.items():
            if seen[name] != value:
                bench.error(f"job {job.id} aborted after its hard decode: {name} {seen[name]}, "
                            f"expected {value}")
    if all(decode.success for decode in decodes.values()):
        bench.error("every hard decode succeeded, so no job waited for a soft core")
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_soft_attempt_start(dut):
    """Jobs that start at the soft attempt, each read as three sensings."""
    bench = Bench(dut, seed=905, max_cycles=15_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    for job, rber in enumerate([0.0, 0.01, 0.03, 0.2]):
        bench.submit(job, bench.new_page(profile, rber=rber), start_step=16, iter_budget=8,
                     job_class=job & 3)
    await bench.finish()
    bench.assert_clean()
