import os

import cocotb

from kyl_model import block, profile_gen
from kyl_model.block import DECODER_HARD, DECODER_SOFT
from kyl_model.nand import Fault
from kyl_model.profile import HDR0_WIDTHS, HDR1_WIDTHS, pack_fields

import codes
from bench import Bench

# hard core 0 and both soft cores
ONE_HARD_CORE = 0xC1

LONG = os.environ.get("KYL_LONG", "0") == "1"


def header(z_sel=0, mb=4, nb=12, kb=8, soft_count=32, hard_words=12, user_bytes=40,
           meta_bytes=20, sweep_limit=8, thresholds=(3,) * 8, bf_weight=1, ms_offset=1):
    hdr0 = pack_fields(list(zip([0, meta_bytes, user_bytes, hard_words, soft_count, kb, nb, mb,
                                 z_sel], HDR0_WIDTHS)))
    hdr1 = pack_fields(list(zip([0] + list(reversed(thresholds)) + [sweep_limit, bf_weight,
                                                                     ms_offset], HDR1_WIDTHS)))
    return hdr0, hdr1


REFUSED = [
    dict(z_sel=3), dict(mb=0), dict(mb=21), dict(nb=0), dict(nb=161),
    dict(z_sel=2, nb=153, kb=100), dict(kb=0), dict(kb=12), dict(kb=13), dict(soft_count=0),
    dict(soft_count=1025), dict(hard_words=0), dict(hard_words=513), dict(sweep_limit=0),
    dict(sweep_limit=17), dict(thresholds=(3, 3, 3, 3, 3, 0, 3, 3)),
    dict(thresholds=(0,) * 8), dict(user_bytes=41), dict(meta_bytes=21),
]
ACCEPTED = [
    dict(), dict(mb=20, nb=160, kb=159), dict(z_sel=2, nb=152, kb=134, user_bytes=4096,
                                               meta_bytes=188),
    dict(soft_count=1024, hard_words=512), dict(sweep_limit=16, thresholds=(15,) * 8),
    dict(sweep_limit=1, thresholds=(1,) * 8), dict(user_bytes=60, meta_bytes=0),
    dict(user_bytes=0, meta_bytes=60),
]


@cocotb.test()
async def test_commit_validation(dut):
    """A profile commit checks the header of the bank it makes current."""
    bench = Bench(dut, seed=601, max_cycles=100_000)
    await bench.start()
    await bench.read(block.REG_BANK_STATUS)
    for fields in REFUSED + ACCEPTED:
        table = bench.model.tables[1]
        bank = 1 - table.current
        await bench.write_table(1, bank, list(enumerate(header(**fields))))
        await bench.write(block.REG_COMMIT, 1)
        await bench.read(block.REG_BANK_STATUS)

    # the other tables commit without a check, and back to a bank still referenced
    for table_id in (block.TABLE_LLR, block.TABLE_RETRY, block.TABLE_SCHED):
        await bench.write(block.REG_COMMIT, table_id)
        await bench.write(block.REG_COMMIT, table_id)
        await bench.read(block.REG_BANK_STATUS)
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    bench.seq_model.fault_for = lambda r: [Fault("hold")]
    bench.submit(3, bench.new_page(profile))
    await bench.wait_for(lambda: bench.seq_model.held, 5000, "job 3 to request its data")
    await bench.load_profile(0, codes.get_profile("tiny_b"))
    await bench.write(block.REG_COMMIT, 0)
    await bench.read(block.REG_BANK_STATUS)
    bench.seq_model.fault_for = lambda r: []
    bench.seq_model.release()
    bench.submit(4, bench.new_page(profile))
    await bench.finish()


@cocotb.test()
async def test_profile_rewrite_between_jobs(dut):
    """A bank rewritten with another code and committed again is decoded with the new code, also
    on a core whose schedule cache held the old one."""
    bench = Bench(dut, seed=602, max_cycles=200_000)
    await bench.start()
    await bench.write(block.REG_CORE_ENABLE, ONE_HARD_CORE)
    sequence = ["tiny", "tiny_b", "tiny_c", "tiny", "tiny_c", "tiny_b", "mid", "tiny"]
    await bench.setup({})
    job = 0
    for name in sequence:
        profile = codes.get_profile(name)
        await bench.load_profile(0, profile)
        for _ in range(3):
            bench.submit(job % 128, bench.new_page(profile, rber=0.002))
            job += 1
        await bench.drain(settle=20)
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_bank_swaps_under_traffic(dut):
    """Profile, retry and LLR banks swapped while jobs flow, with submissions in the cycles around
    each commit and cores drained and restored; every job decodes with the banks it bound to."""
    swaps = 200 if LONG else 24
    drains = 20 if LONG else 4
    # with their soft work 24 swaps take up to 240,000 cycles and 200 swaps 1,900,000, +60 %
    bench = Bench(dut, seed=603, max_cycles=3_000_000 if LONG else 400_000, sub_gap=0.0)
    await bench.start()
    codes_in_turn = [codes.get_profile("tiny"), codes.get_profile("tiny_b")]
    retry_in_turn = [{0: [3, 9], 1: [40]}, {0: [7], 1: [41, 42, 43]}]
    await bench.setup({0: codes_in_turn[0]}, retry=retry_in_turn[0])
    await bench.write(block.REG_IRQ_ENABLE, 0x4)
    state = dict(job=0, running=True, holding=False)

    async def traffic():
        while state["running"]:
            free = bench.free_ids()
            if not state["holding"] and len(bench.sub_queue) < 6 and free:
                job = bench.rng.choice(free)
                current = bench.model.tables[0].current
                profile = bench.model.bank_profile(0, current)
                rates = bench.rng.choice([{"default": 0.0}, {"default": 0.002},
                                          {0: 0.08, "default": 0.0}, {"default": 0.08}])
                bench.submit(job, bench.new_page(profile, rber=rates),
                             job_class=bench.rng.choice([0, 0, 2, 3]),
                             retry_list=bench.rng.choice([0, 1]),
                             start_step=bench.rng.choice([0, 0, 0, 1, 2]))
            await bench.cycles(bench.rng.randrange(5, 40))

    task = cocotb.start_soon(traffic())
    drain_points = set(bench.rng.sample(range(swaps), drains))
    for swap in range(swaps):
        await bench.cycles(bench.rng.randrange(50, 400))
        which = (swap + 1) % 2
        choice = bench.rng.randrange(3)
        table_id = (0, block.TABLE_RETRY, block.TABLE_LLR)[choice]

        # new host jobs would keep the soft pool from the background jobs that still hold the
        # bank to be written, so the traffic holds until that bank is free
        state["holding"] = True
        await bench.wait_bank_free(table_id, 1 - bench.model.tables[table_id].current)
        state["holding"] = False

        if choice == 0:
            await bench.load_profile(0, codes_in_turn[which], commit=False)
        elif choice == 1:
            await bench.load_retry(retry_in_turn[which], commit=False)
        else:
            await bench.load_llr(commit=False)
        # a burst of back-to-back submissions straddles the commit
        for job in bench.free_ids()[:4]:
            profile = bench.model.bank_profile(0, bench.model.tables[0].current)
            bench.submit(job, bench.new_page(profile), start_step=bench.rng.choice([0, 2]))
        await bench.write(block.REG_COMMIT, table_id)
        bench.log.info("swap %d of %d: table %d", swap + 1, swaps, table_id)
        if swap in drain_points:
            core = bench.rng.randrange(6)
            await bench.write(block.REG_CORE_ENABLE, 0xFF & ~(1 << core))
            await bench.cycles(bench.rng.randrange(0, 300))
            await bench.write(block.REG_CORE_ENABLE, 0xFF)
    state["running"] = False
    await task
    await bench.drain()
    commits = set(bench.apb_commit_cycles)
    same = sum(1 for _, job in bench.completions if job.admit_cycle in commits)
    after = sum(1 for _, job in bench.completions if job.admit_cycle - 1 in commits)
    bench.log.info("%d submissions in the cycle of a commit, %d in the cycle after", same, after)
    if not same or not after:
        bench.error("the stimulus put no submission in the cycle of a commit or the one after")
    await bench.read(block.REG_CORE_STATUS)
    await bench.finish()


def quarter_profile():
    """A small code of Z = 256, so the four resident profiles cover every Z."""
    return profile_gen.make_profile(
        "quarter", z=256, mb=4, nb=12, kb=8, user_bytes=200, meta_bytes=40, weights=[3] * 8,
        seed=31, command="dv/tests/top/test_top_banks.py", **codes.SMALL_DECODER)


@cocotb.test()
async def test_four_profiles_resident(dut):
    """Four profiles of Z = 64, 128 and 256 resident at once, two of them in bank 0 and two in
    bank 1 beside an older code, with jobs on every profile interleaved: clean, corrected by a
    hard core, sent to the soft pool, and with a bad CRC."""
    bench = Bench(dut, seed=604, max_cycles=300_000)
    await bench.start()
    resident = {0: codes.get_profile("mid"), 1: codes.get_profile("tiny"),
                2: quarter_profile(), 3: codes.get_profile("heavy")}

    # profiles 1 and 3 are loaded twice, so the code a job must use sits in bank 0
    await bench.setup({1: codes.get_profile("tiny_b"), 3: codes.get_profile("tiny_c")})
    for index, profile in resident.items():
        await bench.load_profile(index, profile)
    banks = [bench.model.tables[index].current for index in range(4)]
    if banks != [1, 0, 1, 0]:
        bench.error(f"current profile banks {banks} after the loads, expected [1, 0, 1, 0]")
    await bench.read(block.REG_BANK_STATUS)

    # rates per job of each profile, rounds interleaved across the profiles
    rates = [0.0, 0.002, 0.02, 0.004, 0.03, 0.0]
    job = 0
    for round_index, rber in enumerate(rates):
        order = list(resident)
        bench.rng.shuffle(order)
        for index in order:
            profile = resident[index]
            page = bench.new_page(profile, rber=rber,
                                  payload_crc=0x0BADC0DE if round_index == 5 else None)
            bench.submit(job, page, profile=index, job_class=bench.rng.randrange(4))
            job += 1
    await bench.drain()

    # every profile must have reached a hard and a soft decoder
    decoders = {index: set() for index in resident}
    for _, record in bench.completions:
        decoders[record.sub["profile"]].add(record.completion["decoder"])
    for index, seen in decoders.items():
        if not {DECODER_HARD, DECODER_SOFT} <= seen:
            bench.error(f"profile {index}: jobs ended on decoders {sorted(seen)}, the stimulus "
                        f"must reach both the hard and the soft cores")
    await bench.finish()


def split_word(word):
    """TBL_DATA0, TBL_DATA1 and TBL_DATA2 of a 72-bit table word."""
    return word & 0xFFFFFFFF, (word >> 32) & 0xFFFFFFFF, word >> 64


async def release_held(bench):
    await bench.wait_for(lambda: bench.seq_model.held, 5000, "the held read to arrive")
    bench.seq_model.fault_for = lambda request: []
    bench.seq_model.release()
    await bench.drain()


@cocotb.test()
async def test_commit_meets_admission(dut):
    """One job submitted in each cycle around a profile commit, and a table word into the bank
    that the commit leaves written right after it. A job admitted in the cycle in which the commit
    is checked binds to the old bank, and its reference refuses the word although it reaches the
    count flops only after the check; one admitted as COMMIT completes binds to the new bank, and
    the word is taken."""
    bench = Bench(dut, seed=605, max_cycles=100_000, sub_gap=0.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    low, middle, high = split_word(dict(profile.table_words())[0])
    offsets = {}
    for delay in range(6):
        old = bench.model.tables[0].current
        await bench.load_profile(0, profile, commit=False)
        await bench.write(block.REG_TBL_ADDR, old << 12)
        await bench.write(block.REG_TBL_DATA0, low)
        await bench.write(block.REG_TBL_DATA1, middle)

        admitted = []
        bench.seq_model.fault_for = lambda request: [Fault("hold")]
        commit = cocotb.start_soon(
            bench.raw_apb_write(block.REG_COMMIT, 0, after_reset=False))
        await bench.cycles(delay)
        bench.submit(delay, bench.new_page(profile), urgent=True,
                     callback=lambda kind, job: admitted.append(job))
        done = await commit
        word = await bench.raw_apb_write(block.REG_TBL_DATA2, high, after_reset=False)
        await bench.read(block.REG_REFCOUNT)
        await bench.wait_for(lambda: admitted, 100, "the submission to be taken")
        offset = admitted[0].admit_cycle - done["cycle"]
        offsets[offset] = "refused" if word["slverr"] else "taken"
        bench.log.info("admission %+d cycles from the COMMIT completion, word into the old bank "
                       "%s", offset, offsets[offset])
        await release_held(bench)
    if offsets.get(-1) != "refused" or offsets.get(0) != "taken":
        bench.error(f"outcomes by admission cycle {offsets}: the stimulus must admit a job in the "
                    f"check cycle of the commit (-1, word refused) and in its completion cycle "
                    f"(0, word taken)")
    await bench.finish()


@cocotb.test()
async def test_write_meets_release(dut):
    """Table words written back to back into a shadow bank while the last job bound to it
    completes. A word checked in the cycle in which the job's record enters the completion queue,
    or earlier, is refused, and one checked in a later cycle is taken, though the decrement reaches
    the count flops only a cycle after the check."""
    bench = Bench(dut, seed=606, max_cycles=100_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    low, middle, high = split_word(dict(profile.table_words())[0])
    entries = []

    def entry_seen(cycle):
        if int(dut.entry_valid.value) and int(dut.entry_ready.value):
            entries.append(cycle)

    bench.on_cycle.append(entry_seen)
    model_refusal = bench.model.write_refusal
    outcomes = set()
    for delay in range(6):
        bank = bench.model.tables[0].current
        await bench.load_profile(0, profile, commit=False)
        bench.seq_model.fault_for = lambda request: [Fault("hold")]
        bench.submit(delay, bench.new_page(profile))
        await bench.wait_for(lambda: bench.seq_model.held, 5000, "the held read to arrive")
        await bench.write(block.REG_COMMIT, 0)
        await bench.write(block.REG_TBL_ADDR, bank << 12)
        await bench.write(block.REG_TBL_DATA0, low)
        await bench.write(block.REG_TBL_DATA1, middle)
        entries.clear()

        # The word is checked in the cycle before pready, and the record's own cycle of entry
        # still counts the reference there.
        def refusal(address, data, live_ids=None):
            if address != block.REG_TBL_DATA2:
                return model_refusal(address, data, live_ids)
            check = bench.cycle - 1
            if entries and entries[0] < check:
                return None
            return "reference count not zero"

        bench.model.write_refusal = refusal
        bench.seq_model.fault_for = lambda request: []
        bench.seq_model.release()
        await bench.cycles(delay)
        start = bench.cycle
        while bench.cycle - start < 5000:
            word = await bench.raw_apb_write(block.REG_TBL_DATA2, high, after_reset=False)
            check = word["cycle"] - 1
            if entries and check - entries[0] in (0, 1):
                outcomes.add((check - entries[0], bool(word["slverr"])))
            if not word["slverr"]:
                break
        bench.model.write_refusal = model_refusal
        if not entries:
            bench.error(f"job {delay} never entered the completion queue")
        await bench.drain()
    bench.on_cycle.remove(entry_seen)
    bench.log.info("words checked at the entry cycle and the one after: %s", sorted(outcomes))
    if not {(0, True), (1, False)} <= outcomes:
        bench.error(f"the stimulus must check a word in the cycle of the entry and in the cycle "
                    f"after it; checked {sorted(outcomes)}")
    await bench.finish()
