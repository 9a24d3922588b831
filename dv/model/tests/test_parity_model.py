import zlib

import numpy as np
import pytest

from kyl_model import block, crc, encoder, parity, soft
from kyl_model.parity import (RECORD_ADDED, RECORD_FAILED, RECORD_NOTHING, ROLE_COMBINE,
                              ROLE_MEMBER, ParityModel)
from kyl_model.stripe import Stripe

from parity_env import (clean_reads, complete, new_model, run_job, run_reads, shipped, small,
                        submission, write_table)

# D, C0(D) and R0(D) of each shipped profile, as the interface document tabulates them
SPEC_OFFSETS = {
    "production": (4284, 0xAD27039D, 0xE175CAF3),
    "z128": (2140, 0xB3636F01, 0x393411C9),
    "z64": (1068, 0xB708328A, 0xE66CEB65),
    "heavy": (236, 0x00676D9C, 0x439EDBEC),
}


def random_bits(rng, n):
    return rng.integers(0, 2, n, dtype=np.uint8)


def opened(acc=0):
    model = ParityModel()
    model.open(acc)
    return model


# accumulator

def test_fresh_accumulator_reads_zero():
    model = ParityModel()
    acc = model.accs[0]
    assert acc.fresh and not acc.open and acc.words == 0
    assert model.status(0) == parity.PAR_STATUS_RESET
    assert not acc.image_bits(1000).any()
    assert not acc.read_word(75).any()

    model.open(0)
    bits = random_bits(np.random.default_rng(1), 1500)
    assert model.stream(1, 0, 0, bits, crc_ok=True).committed
    assert (acc.image_bits(1500) == bits).all()

    # an open starts it afresh over the copies that the stream left
    model.open(0)
    assert acc.fresh and acc.words == 0 and acc.counts() == (0, 0, 0)
    assert not acc.image_bits(1500).any()
    assert not acc.read_word(0).any()


def test_stream_xor_over_two_copies():
    rng = np.random.default_rng(2)
    model = opened()
    acc = model.accs[0]
    streams = [random_bits(rng, 3000) for _ in range(3)]
    expected = np.zeros(3000, dtype=np.uint8)
    for job, bits in enumerate(streams):
        current = acc.current
        assert model.stream(job, 0, 0, bits, crc_ok=True).committed
        assert acc.current == 1 - current
        expected ^= bits
        assert (acc.image_bits(3000) == expected).all()

    # a dropped stream writes the other copy and leaves the image
    current = acc.current
    verdict = model.stream(9, 0, 3, random_bits(rng, 3000), crc_ok=False)
    assert not verdict.committed and acc.current == current
    assert (acc.image_bits(3000) == expected).all()
    assert model.records.get(9, RECORD_NOTHING) == RECORD_NOTHING


def test_words_above_the_word_count_are_undefined():
    model = opened()
    model.stream(1, 0, 0, np.ones(600, dtype=np.uint8), crc_ok=True)
    acc = model.accs[0]
    assert acc.words == 2
    assert acc.read_word(1)[:88].all() and not acc.read_word(1)[88:].any()
    assert acc.read_word(2) is None
    with pytest.raises(ValueError):
        acc.image_bits(1025)


def test_verdicts_and_records():
    rng = np.random.default_rng(3)
    cases = [
        # step, crc_ok, failed, committed, record
        (0, True, False, True, RECORD_ADDED),
        (5, True, False, True, RECORD_ADDED),
        (16, True, False, True, RECORD_ADDED),
        (0, False, False, False, RECORD_NOTHING),
        (15, False, False, False, RECORD_NOTHING),
        (16, False, False, True, RECORD_FAILED),
        (16, False, True, True, RECORD_FAILED),
        (16, True, True, True, RECORD_FAILED),
    ]
    for step, crc_ok, failed, committed, record in cases:
        model = opened()
        verdict = model.stream(7, 0, step, random_bits(rng, 800), crc_ok, failed)
        assert verdict.committed == committed, (step, crc_ok, failed)
        assert model.records.get(7, RECORD_NOTHING) == record
        assert model.accs[0].fresh != committed


def test_word_count_of_the_first_stream():
    rng = np.random.default_rng(4)
    model = opened()
    acc = model.accs[0]

    # a dropped stream sets nothing, and a fresh accumulator takes any length
    assert not model.stream(1, 0, 0, random_bits(rng, 2000), crc_ok=False).committed
    assert acc.fresh and acc.words == 0
    first = random_bits(rng, 1100)
    assert model.stream(2, 0, 0, first, crc_ok=True).committed
    assert acc.words == 3

    # another length is dropped whatever its verdict, also at step 16
    for step, crc_ok in ((0, True), (16, False), (16, True)):
        verdict = model.stream(3, 0, step, random_bits(rng, 2000), crc_ok)
        assert not verdict.committed and "word count" in verdict.reason
    assert acc.words == 3 and (acc.image_bits(1100) == first).all()

    # same words, other length within them
    assert model.stream(4, 0, 0, random_bits(rng, 1500), crc_ok=True).committed
    assert acc.words == 3


def test_counts_at_free_follow_the_record():
    model = opened(2)
    rng = np.random.default_rng(5)
    for job in range(6):
        model.admit(job, ROLE_MEMBER, 2)
    assert model.status(2) >> 8 & 0xFF == 6
    model.stream(0, 2, 0, random_bits(rng, 512), crc_ok=True)
    model.stream(1, 2, 16, random_bits(rng, 512), crc_ok=False)
    model.stream(2, 2, 3, random_bits(rng, 512), crc_ok=False)
    model.stream(3, 2, 16, random_bits(rng, 512), crc_ok=False, failed=True)
    expected = {0: RECORD_ADDED, 1: RECORD_FAILED, 2: RECORD_NOTHING, 3: RECORD_FAILED,
                4: RECORD_NOTHING, 5: RECORD_NOTHING}
    for job, record in expected.items():
        assert model.free(job, ROLE_MEMBER, 2) == record
    assert model.accs[2].counts() == (1, 2, 3)
    assert model.counts_word(2) == 1 | 2 << 8 | 3 << 16
    assert model.members[2] == 0


def test_counts_saturate():
    model = opened(1)
    for job in range(300):
        model.admit(job % 128, ROLE_MEMBER, 1)
        model.free(job % 128, ROLE_MEMBER, 1)
    assert model.accs[1].counts() == (0, 0, 255)


# open, close and status

def test_open_and_close_refusals():
    model = ParityModel()
    assert model.open_refusal(0) is None
    model.open(0)
    model.admit(1, ROLE_MEMBER, 0)
    assert model.open_refusal(0) is not None
    assert model.open_refusal(1) is None
    assert model.open_refusal(1, pending={1}) is not None
    model.free(1, ROLE_MEMBER, 0)
    assert model.open_refusal(0) is None
    model.stream(5, 0, 0, np.ones(512, dtype=np.uint8), True)
    model.admit(2, ROLE_COMBINE, 0)
    assert model.status(0) == 0b101 | 1 << 16
    assert model.open_refusal(0) is not None
    model.free(2, ROLE_COMBINE, 0)

    # close keeps the counts; closing a closed one changes nothing
    model.admit(3, ROLE_MEMBER, 0)
    model.free(3, ROLE_MEMBER, 0)
    model.close(0)
    model.close(0)
    assert model.counts_word(0) == 2 << 16
    assert model.status(0) == 1 << 16


def test_registers_of_the_block_model():
    profile = small()
    model = new_model({0: profile})
    for acc in range(4):
        assert model.reg_read(parity.REG_PAR_STATUS + 4 * acc)[0].exact == 2
        assert model.reg_read(parity.REG_PAR_COUNTS + 4 * acc)[0].exact == 0
    assert model.reg_read(parity.REG_PAR_OPEN)[0].exact == 0
    assert model.reg_write(parity.REG_PAR_STATUS, 1) == "read-only register"
    assert model.reg_write(parity.REG_PAR_OPEN, 3) is None
    assert model.reg_read(parity.REG_PAR_STATUS + 12)[0].exact == 3

    outcome, job = model.submit(submission(4, role=ROLE_MEMBER, acc=3))
    assert outcome == "admitted"
    assert model.reg_write(parity.REG_PAR_OPEN, 3) is not None
    assert model.reg_write(parity.REG_PAR_CLOSE, 3) is not None
    assert model.reg_write(parity.REG_PAR_OPEN, 2, pending_parity={2}) is not None
    assert model.reg_read(parity.REG_PAR_STATUS + 12)[0].exact == 3 | 1 << 8
    run_reads(model, job, clean_reads(encoder.random_codeword(
        profile, np.random.default_rng(6))[0]))
    complete(model, job)
    assert model.reg_read(parity.REG_PAR_COUNTS + 12)[0].exact == 1
    assert model.reg_read(parity.REG_CNT_PAR_COMMITS)[0].exact == 1
    assert model.reg_read(parity.REG_CNT_PAR_COMMITS)[0].exact == 0
    assert model.reg_write(parity.REG_PAR_CLOSE, 3) is None
    assert model.reg_read(parity.REG_PAR_STATUS + 12)[0].exact == parity.words_of(profile.n) << 16

    # without the feature the registers stay undefined
    plain = block.BlockModel(model.codec)
    assert plain.reg_write(parity.REG_PAR_OPEN, 0) == "undefined address"
    assert plain.reg_read(parity.REG_PAR_STATUS)[1] == "undefined address"


# admission

def admit_one_member(model, profile, acc=0, job=1, seed=7):
    x = encoder.random_codeword(profile, np.random.default_rng(seed))[0]
    outcome, _, record = run_job(model, submission(job, role=ROLE_MEMBER, acc=acc),
                                 clean_reads(x))
    assert outcome == "admitted" and record["status"] == block.STATUS_OK
    return x


def test_admission_rules():
    profile, other = small("tiny"), small("long")
    model = new_model({0: profile, 1: other})

    def outcome(sub):
        result, job = model.submit(sub)
        return result, job

    # role 3, and a lost read without a combine
    for sub in (submission(1, role=3), submission(1, role=ROLE_MEMBER, read_lost=1),
                submission(1, read_lost=1)):
        result, job = outcome(sub)
        assert result == "rejected", sub
        assert complete(model, job)["par_added"] == 0

    # closed accumulator, for members and combines
    for role in (ROLE_MEMBER, ROLE_COMBINE):
        result, job = outcome(submission(1, role=role, acc=1))
        assert result == "rejected" and "closed" in job.reject_reason
        complete(model, job)

    # fresh accumulator
    model.reg_write(parity.REG_PAR_OPEN, 0)
    result, job = outcome(submission(1, role=ROLE_COMBINE))
    assert "fresh" in job.reject_reason
    complete(model, job)
    admit_one_member(model, profile)

    # combine while a member is live, member while a combine is live, two combines
    result, member = outcome(submission(2, role=ROLE_MEMBER))
    assert result == "admitted"
    result, job = outcome(submission(3, role=ROLE_COMBINE))
    assert "member" in job.reject_reason
    complete(model, job)
    run_reads(model, member, clean_reads(encoder.random_codeword(
        profile, np.random.default_rng(8))[0]))
    complete(model, member)
    result, combine = outcome(submission(3, role=ROLE_COMBINE))
    assert result == "admitted" and combine.step == block.STEP_SOFT
    result, job = outcome(submission(4, role=ROLE_MEMBER))
    assert "combine" in job.reject_reason
    complete(model, job)
    result, job = outcome(submission(5, role=ROLE_COMBINE))
    assert "another combine" in job.reject_reason
    complete(model, job)

    # the rejected jobs were never live, and other accumulators are not held
    assert model.parity.members[0] == 0 and model.parity.combine[0]
    model.reg_write(parity.REG_PAR_OPEN, 1)
    result, job = outcome(submission(6, role=ROLE_MEMBER, acc=1))
    assert result == "admitted"


def test_combine_of_another_word_count_is_rejected():
    profile, other = small("tiny"), small("long")
    model = new_model({0: profile, 1: other})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    admit_one_member(model, profile)
    result, job = model.submit(submission(2, role=ROLE_COMBINE, profile=1))
    assert result == "rejected" and "word count" in job.reject_reason
    complete(model, job)
    result, job = model.submit(submission(2, role=ROLE_COMBINE, profile=0))
    assert result == "admitted"


def test_member_of_another_length_is_dropped_and_lost():
    profile, other = small("tiny"), small("long")
    model = new_model({0: profile, 1: other})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    first = admit_one_member(model, profile)
    x = encoder.random_codeword(other, np.random.default_rng(9))[0]
    outcome, job, record = run_job(model, submission(2, role=ROLE_MEMBER, profile=1),
                                   clean_reads(x))
    assert record["status"] == block.STATUS_OK
    assert not job.outputs[-1].verdict.committed
    assert model.parity.accs[0].counts() == (1, 0, 1)
    assert (model.parity.accs[0].image_bits(profile.n) == first).all()
    assert model.counters["par_drops"] == [1, 1]


def test_lost_read_with_weight_zero_is_rejected():
    profile = small()
    model = new_model({0: profile}, weights=(15, 0, 5, 3))
    model.reg_write(parity.REG_PAR_OPEN, 0)
    admit_one_member(model, profile)
    result, job = model.submit(submission(2, role=ROLE_COMBINE, read_lost=1))
    assert result == "admitted" and job.par_weight == 15
    model.lost_read(job)
    complete(model, job)

    # one failed member selects weight 0, and a lost member makes W 0 whatever the map holds
    model.parity.accs[0].failed = 1
    result, job = model.submit(submission(3, role=ROLE_COMBINE, read_lost=1))
    assert result == "rejected" and "weight 0" in job.reject_reason
    complete(model, job)
    result, job = model.submit(submission(3, role=ROLE_COMBINE))
    assert result == "admitted" and job.par_weight == 0
    model.finish(job, block.STATUS_ABORTED)
    complete(model, job)
    model.parity.accs[0].failed = 0
    model.parity.accs[0].lost = 1
    result, job = model.submit(submission(4, role=ROLE_COMBINE, read_lost=1))
    assert result == "rejected"
    complete(model, job)


def test_combine_start_step_is_not_checked():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    admit_one_member(model, profile)
    result, job = model.submit(submission(2, role=ROLE_COMBINE, start_step=31))
    assert result == "admitted" and job.step == block.STEP_SOFT
    result, job = model.submit(submission(3, start_step=31))
    assert result == "rejected" and job.reject_reason == "start step"


# CRC offset

@pytest.mark.parametrize("name", sorted(SPEC_OFFSETS))
def test_crc_offset_constants(name):
    profile = shipped(name)
    count, offset, residue = SPEC_OFFSETS[name]
    assert crc.data_count(profile) == count
    assert crc.zero_crc(count) == zlib.crc32(bytes(count)) == offset
    assert crc.zero_residue(count) == zlib.crc32(bytes(count + 4)) ^ 0xFFFFFFFF == residue

    # a marked message ends at R0 from the usual start and at 0 from a start of 0
    rng = np.random.default_rng(count)
    data = rng.integers(0, 256, count, dtype=np.uint8).tobytes()
    plain = data + zlib.crc32(data).to_bytes(4, "little")
    marked = data + (zlib.crc32(data) ^ offset).to_bytes(4, "little")
    assert crc.crc_register(plain) == crc.CRC_RESIDUE
    assert crc.crc_register(marked) == residue
    assert crc.crc_register(marked, start=0) == 0
    assert crc.crc_register(plain, start=0) != 0


def test_a_profile_without_data_has_no_offset():
    assert crc.zero_crc(0) == 0


def test_marked_check():
    profile = small()
    stripe = Stripe(profile, 2, seed=3)
    page = stripe.parity.x
    assert crc.check(profile, page, None, even=True)[0]
    assert not crc.check(profile, page, None)[0]
    data = stripe.members[0].x
    assert crc.check(profile, data, None)[0]
    assert not crc.check(profile, data, None, even=True)[0]
    assert crc.check(profile, np.zeros(profile.n, dtype=np.uint8), None, even=True)[0]


# combining LLRs

def test_combine_llr_every_value():
    for weight in range(16):
        for field in range(32):
            value = field - 32 if field >= 16 else field
            for bit in (0, 1):
                got = int(parity.combine_llr([value], [bit], weight)[0])
                exact = value + weight if bit == 0 else value - weight
                assert got == max(-15, min(15, exact))
    with pytest.raises(ValueError):
        parity.combine_llr([0], [0], 16)


def test_map_word_layout():
    word = parity.map_word([1, -1], list(range(-4, 4)), (15, 9, 4, 1))
    assert word >> 50 == 15 | 9 << 4 | 4 << 8 | 1 << 12
    assert parity.map_weights(word) == [15, 9, 4, 1]
    assert parity.three_sense_fields(word) == list(range(-4, 4))
    assert soft.LlrMap.from_word(word & ((1 << 50) - 1)).three_sense == list(range(-4, 4))
    assert parity.map_weights(word | 0x3F << 66) == [15, 9, 4, 1]
    for failed, lost, weight in ((0, 0, 15), (1, 0, 9), (2, 0, 4), (3, 0, 1), (200, 0, 1),
                                 (0, 1, 0), (2, 255, 0)):
        assert parity.bound_weight(word, failed, lost) == weight


def test_combining_llrs_of_sensed_and_lost_reads():
    rng = np.random.default_rng(10)
    three = [9, 1, 3, -2, 2, -3, -1, -16]
    word = parity.map_word([5, -5], three, (12, 6, 3, 2))
    reads = [random_bits(rng, 4096) for _ in range(3)]
    image = random_bits(rng, 4096)
    got = parity.combining_llrs(word, reads, image, 6)
    pattern = reads[0] + 2 * reads[1] + 4 * reads[2]
    channel_llr = np.array(three)[pattern]
    assert (got == np.clip(np.where(image == 0, channel_llr + 6, channel_llr - 6), -15, 15)).all()
    lost = parity.combining_llrs(word, None, image, 6)
    assert (lost == np.where(image == 0, 6, -6)).all()


def test_weight_is_bound_with_the_llr_bank():
    profile = small()
    model = new_model({0: profile}, weights=(11, 8, 5, 3))
    model.reg_write(parity.REG_PAR_OPEN, 0)
    x = admit_one_member(model, profile)
    result, job = model.submit(submission(2, role=ROLE_COMBINE, read_lost=1))
    assert job.par_weight == 11
    bound = job.binding.llr_bank

    # a commit of new weights before the load leaves the job with its bank and weight
    write_table(model, block.TABLE_LLR,
                [(m, parity.map_word([7, -7], [7, 0, 2, -2, 2, -2, 0, -7], (4, 4, 4, 4)))
                 for m in range(8)])
    assert model.tables[block.TABLE_LLR].current != bound
    llr = model.soft_llrs(job, None)
    assert (llr == np.where(x == 0, 11, -11)).all()
    model.lost_read(job)
    record = complete(model, job)
    assert record["status"] == block.STATUS_OK
    result, job = model.submit(submission(3, role=ROLE_COMBINE, read_lost=1))
    assert job.par_weight == 4


# combine jobs

def test_combine_completion_of_a_lost_read():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 1)
    stripe = Stripe(profile, 3, seed=11)
    for member in stripe.members[1:]:
        outcome, job, record = run_job(model, submission(member.index + 1, role=ROLE_MEMBER,
                                                         acc=1), clean_reads(member.x))
        assert record["status"] == block.STATUS_OK
    assert model.parity.accs[1].counts() == (3, 0, 0)
    outcome, job, record = run_job(model, submission(9, role=ROLE_COMBINE, acc=1, read_lost=1),
                                   None)
    assert outcome == "admitted"
    assert record["status"] == block.STATUS_OK
    assert record["decoder"] == block.DECODER_SOFT and record["final_step"] == block.STEP_SOFT
    assert (record["par_added"], record["par_failed"], record["par_lost"]) == (3, 0, 0)
    assert record["corr_0to1"] == 0 and record["corr_1to0"] == 0 and record["reserved"] == 0
    assert (job.steps[-1].soft.x == stripe.members[0].x).all()
    assert not model.is_track_sample(job, record)
    assert job.outputs[-1].check.data == stripe.members[0].user + stripe.members[0].meta
    assert model.parity.combine[1] is False


def test_combine_corrections_against_its_first_sensing():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    stripe = Stripe(profile, 1, seed=12)
    target, member = stripe.members
    run_job(model, submission(1, role=ROLE_MEMBER, even=0), clean_reads(member.x))
    reads = clean_reads(target.x)
    flips = [3, 40, 41, 300]
    reads[0][flips] ^= 1
    reads[1][flips[:2]] ^= 1
    outcome, job, record = run_job(model, submission(2, role=ROLE_COMBINE, track_en=1), reads)
    assert record["status"] == block.STATUS_OK
    ones = int(np.count_nonzero(target.x[flips] == 1))
    assert (record["corr_0to1"], record["corr_1to0"]) == (ones, len(flips) - ones)
    assert not model.is_track_sample(job, record)


def test_member_completions_carry_no_counts():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    x = encoder.random_codeword(profile, np.random.default_rng(13))[0]
    _, _, record = run_job(model, submission(1, role=ROLE_MEMBER), clean_reads(x))
    assert (record["par_added"], record["par_failed"], record["par_lost"]) == (0, 0, 0)
    assert block.PAR_SUB.width == 194 and block.PAR_CPL.width == 184
    packed = block.PAR_CPL.pack(par_added=1, par_failed=2, par_lost=3)
    assert packed >> 160 == 1 | 2 << 8 | 3 << 16
    assert block.PAR_SUB.pack(par_role=2, par_acc=3, read_lost=1, par_even=1) >> 188 == \
        0b111110


# members through the ladder

def test_member_last_decode_miscorrects():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    user = bytes(range(profile.user_bytes))
    meta = bytes(profile.meta_bytes)
    info = encoder.info_bits(profile, user, meta)
    start = 8 * crc.data_count(profile)
    info[start:start + 32] ^= 1
    wrong = encoder.encode_info(profile, info)
    outcome, job, record = run_job(model, submission(1, role=ROLE_MEMBER), clean_reads(wrong))
    assert record["status"] == block.STATUS_UNCORRECTABLE
    assert record["final_step"] == block.STEP_SOFT and record["syndrome_weight"] == 0
    assert record["miscorrections"] == 3
    assert [o.verdict.committed for o in job.outputs] == [False, False, True]
    assert model.parity.accs[0].counts() == (0, 1, 0)
    assert (model.parity.accs[0].image_bits(profile.n) == wrong).all()


def test_member_failed_soft_attempt_streams_its_decisions():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    x = encoder.random_codeword(profile, np.random.default_rng(14))[0]
    noisy = x ^ (np.random.default_rng(15).random(profile.n) < 0.2).astype(np.uint8)
    outcome, job, record = run_job(model, submission(1, role=ROLE_MEMBER, budget=3),
                                   clean_reads(noisy))
    assert record["status"] == block.STATUS_UNCORRECTABLE and record["syndrome_weight"] > 0
    soft_attempt = job.steps[-1]
    assert soft_attempt.step == block.STEP_SOFT and not soft_attempt.soft.success
    assert soft_attempt.verdict.committed and soft_attempt.verdict.record == RECORD_FAILED
    assert not soft_attempt.outputs
    assert record["syndrome_weight"] == soft_attempt.soft.syndrome_weight
    assert (model.parity.accs[0].image_bits(profile.n) == soft_attempt.soft.x).all()
    assert model.parity.accs[0].counts() == (0, 1, 0)


def test_rejected_member_is_not_counted():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    _, job, record = run_job(model, submission(1, role=ROLE_MEMBER, budget=0), None)
    assert record["status"] == block.STATUS_REJECTED
    assert model.parity.accs[0].counts() == (0, 0, 0) and model.parity.members[0] == 0


def test_abort_and_dma_error_follow_the_record():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    rng = np.random.default_rng(16)

    # abort after the commit: the record stands, and an aborted status leaves both outcomes
    # open until the counts are read
    x = encoder.random_codeword(profile, rng)[0]
    outcome, job = model.submit(submission(1, role=ROLE_MEMBER))
    run_reads(model, job, clean_reads(x))
    model.abort(job)
    assert job.expected["status"].choices == {block.STATUS_OK, block.STATUS_ABORTED}
    model.entered_queue(job, seen_status=block.STATUS_ABORTED)
    counts = model.reg_read(parity.REG_PAR_COUNTS)[0]
    assert counts.choices == {1, 1 << 16}
    with pytest.raises(ValueError):
        model.submit(submission(9, role=ROLE_COMBINE))
    assert model.reg_read(parity.REG_PAR_COUNTS, seen=1)[0].accepts(1)
    assert model.reg_read(parity.REG_PAR_COUNTS)[0].exact == 1
    assert model.parity.accs[0].counts() == (1, 0, 0)

    # an abort that met the decision of a member that then completed ok
    z = encoder.random_codeword(profile, rng)[0]
    outcome, job = model.submit(submission(5, role=ROLE_MEMBER))
    run_reads(model, job, clean_reads(z))
    model.abort(job)
    model.entered_queue(job, seen_status=block.STATUS_OK)
    assert not model.parity_alternatives
    assert model.parity.accs[0].counts() == (2, 0, 0)
    assert (model.parity.accs[0].image_bits(profile.n) == x ^ z).all()
    x ^= z

    # abort before the read: nothing committed, counted lost
    outcome, job = model.submit(submission(2, role=ROLE_MEMBER))
    model.abort(job)
    complete(model, job)
    assert model.parity.accs[0].counts() == (2, 0, 1)

    # DMA error after a committed stream: counted added
    y = encoder.random_codeword(profile, rng)[0]
    outcome, job = model.submit(submission(3, role=ROLE_MEMBER))
    run_reads(model, job, clean_reads(y))
    model.dma_error(job)
    record = complete(model, job)
    assert record["status"] == block.STATUS_DMA_ERROR
    assert model.parity.accs[0].counts() == (3, 0, 1)
    assert (model.parity.accs[0].image_bits(profile.n) == x ^ y).all()
    assert model.counters["par_commits"] == [3, 3] and model.counters["par_drops"] == [0, 0]


def test_dma_error_after_a_dropped_stream_counts_lost():
    # without a soft core the ladder ends at the read of the dropped stream
    profile = small()
    model = new_model({0: profile}, soft_cores=0)
    model.reg_write(parity.REG_PAR_OPEN, 0)
    info = encoder.info_bits(profile, bytes(profile.user_bytes), bytes(profile.meta_bytes))
    info[8 * crc.data_count(profile)] ^= 1
    wrong = encoder.encode_info(profile, info)
    outcome, job = model.submit(submission(4, role=ROLE_MEMBER))
    run_reads(model, job, clean_reads(wrong))
    assert not job.outputs[-1].verdict.committed
    model.dma_error(job, job.outputs[0])
    record = complete(model, job)
    assert record["status"] == block.STATUS_DMA_ERROR
    assert model.parity.accs[0].counts() == (0, 0, 1) and model.parity.accs[0].fresh
    assert model.counters["par_drops"] == [1, 1]


def test_commit_taken_back():
    rng = np.random.default_rng(17)
    model = opened()
    first, second = random_bits(rng, 700), random_bits(rng, 700)
    model.stream(1, 0, 0, first, True)
    model.stream(2, 0, 16, second, False)
    assert model.undo_commit(2)
    assert (model.accs[0].image_bits(700) == first).all() and not model.accs[0].fresh
    assert model.records[2] == RECORD_NOTHING
    assert model.undo_commit(1) and model.accs[0].fresh and model.accs[0].words == 0
    assert not model.undo_commit(1)


def test_reset_closes_every_accumulator():
    profile = small()
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 0)
    admit_one_member(model, profile)
    model.reset()
    for acc in range(4):
        assert model.reg_read(parity.REG_PAR_STATUS + 4 * acc)[0].exact == 2
        assert model.reg_read(parity.REG_PAR_COUNTS + 4 * acc)[0].exact == 0
    assert not model.parity.records


# stripes

@pytest.mark.parametrize("pages", [1, 2, 3, 4])
def test_stripe_parity_page(pages):
    profile = shipped("heavy")
    stripe = Stripe(profile, pages, seed=pages, rbers=[1e-3] * (pages + 1))
    page = stripe.parity
    assert page.even == (pages % 2 == 0)
    assert encoder.check(profile, page.x)
    assert crc.check(profile, page.x, None, even=page.even)[0]
    assert not crc.check(profile, page.x, None, even=not page.even)[0]
    for member in stripe.members:
        assert (stripe.xor_of_others(member.index) == member.x).all()
        assert len(member.reads) == 3
        errors = np.count_nonzero(member.reads[0] != member.x)
        assert errors < 0.01 * profile.n


def test_stripe_rebuild_through_the_block_model():
    profile = shipped("heavy")
    model = new_model({0: profile})
    model.reg_write(parity.REG_PAR_OPEN, 2)
    stripe = Stripe(profile, 2, seed=21, rbers=[3e-3, 3e-3, 3e-3])
    target = stripe.members[2]
    for member in stripe.members[:2]:
        _, _, record = run_job(model, submission(member.index + 1, role=ROLE_MEMBER, acc=2),
                               member.reads)
        assert record["status"] == block.STATUS_OK
    for lost in (1, 0):
        outcome, job, record = run_job(
            model, submission(5 + lost, role=ROLE_COMBINE, acc=2, read_lost=lost, even=1),
            None if lost else target.reads)
        assert record["status"] == block.STATUS_OK, lost
        assert (job.steps[-1].soft.x == target.x).all()
        assert record["par_added"] == 2
    assert model.reg_read(parity.REG_PAR_STATUS + 8)[0].exact == 1 | parity.words_of(profile.n) << 16


def test_weight_zero_combine_is_the_soft_attempt():
    rng = np.random.default_rng(18)
    three = [9, 1, 3, -2, 2, -3, -1, -9]
    word = parity.map_word([5, -5], three, (0, 0, 0, 0))
    reads = [random_bits(rng, 2000) for _ in range(3)]
    plain = soft.LlrMap([5, -5], three).map_three(*reads)
    assert (parity.combining_llrs(word, reads, random_bits(rng, 2000), 0) == plain).all()

    # a map entry of -16 leaves the combining stage saturated at -15
    word = parity.map_word([5, -5], [-16] * 8)
    assert (parity.combining_llrs(word, reads, np.zeros(2000, dtype=np.uint8), 0) == -15).all()


def test_sensed_combine_with_a_failed_member():
    profile = shipped("heavy")
    model = new_model({0: profile}, weights=(15, 6, 4, 3))
    model.reg_write(parity.REG_PAR_OPEN, 0)
    stripe = Stripe(profile, 3, seed=30, rbers=[3e-3, 3e-3, 3e-3, 3e-3])
    target, failing = stripe.members[0], stripe.members[1]
    noisy = failing.x ^ (np.random.default_rng(31).random(profile.n) < 0.06).astype(np.uint8)
    _, job, record = run_job(model, submission(2, role=ROLE_MEMBER, budget=2), clean_reads(noisy))
    assert record["status"] == block.STATUS_UNCORRECTABLE
    for member in stripe.members[2:]:
        run_job(model, submission(member.index + 1, role=ROLE_MEMBER, even=member.even),
                member.reads)
    acc = model.parity.accs[0]
    assert acc.counts() == (2, 1, 0)
    residual = acc.image_bits(profile.n) ^ target.x
    assert (residual == job.steps[-1].soft.x ^ failing.x).all()

    outcome, combine, record = run_job(model, submission(9, role=ROLE_COMBINE), target.reads)
    assert combine.par_weight == 6
    expected = parity.combining_llrs(model.map_word(combine.binding.llr_bank, 0), target.reads,
                                     target.x ^ residual, 6)
    assert (model.soft_llrs(combine, target.reads) == expected).all()
    assert (record["par_added"], record["par_failed"], record["par_lost"]) == (2, 1, 0)
    assert record["status"] == block.STATUS_OK
    assert (combine.steps[-1].soft.x == target.x).all()


def test_model_without_the_feature():
    profile = small()
    model = new_model({0: profile})
    plain = block.BlockModel(model.codec, soft_cores=2)
    for table_id, table in enumerate(model.tables):
        plain.tables[table_id] = table
    x = encoder.random_codeword(profile, np.random.default_rng(19))[0]
    sub = {name: value for name, value in submission(1).items() if not name.startswith("par_")
           and name != "read_lost"}
    outcome, job = plain.submit(sub)
    run_reads(plain, job, clean_reads(x))
    assert set(job.expected) == {name for name, _ in block.CPL.fields}
    assert job.expected["status"].exact == block.STATUS_OK
    assert plain.parity is None and 0x0D8 not in plain.registers


def test_ring_record_holds_the_counts():
    word = block.PAR_CPL.pack(job=5, par_added=7, par_failed=8, par_lost=9)
    record = block.ring_record(word, 1, block.PAR_CPL.width)
    assert record[20:23] == bytes([7, 8, 9]) and record[63] == 0x80 and len(record) == 64
    assert record[:20] == block.ring_record(word & ((1 << 154) - 1), 1)[:20]


def test_parity_page_mark_with_every_role():
    profile = small()
    model = new_model({0: profile})
    stripe = Stripe(profile, 2, seed=40)
    _, _, record = run_job(model, submission(1, even=1), clean_reads(stripe.parity.x))
    assert record["status"] == block.STATUS_OK and record["miscorrections"] == 0
    _, _, record = run_job(model, submission(2), clean_reads(stripe.parity.x))
    assert record["status"] == block.STATUS_UNCORRECTABLE and record["miscorrections"] == 3
    _, _, record = run_job(model, submission(3, even=1), clean_reads(stripe.members[0].x))
    assert record["status"] == block.STATUS_UNCORRECTABLE

    # the marked parity page as a member is added, and unmarked it is counted failed
    model.reg_write(parity.REG_PAR_OPEN, 0)
    model.reg_write(parity.REG_PAR_OPEN, 1)
    run_job(model, submission(4, role=ROLE_MEMBER, acc=0, even=1), clean_reads(stripe.parity.x))
    run_job(model, submission(5, role=ROLE_MEMBER, acc=1), clean_reads(stripe.parity.x))
    assert model.parity.accs[0].counts() == (1, 0, 0)
    assert model.parity.accs[1].counts() == (0, 1, 0)
