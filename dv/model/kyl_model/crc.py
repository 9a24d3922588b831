"""Post-decode check: CRC-32 of the data and correction counts against the sense-0 read."""

import zlib

import numpy as np

CORR_MAX = 65535
CRC_POLY = 0xEDB88320
CRC_INIT = 0xFFFFFFFF
# raw register after a message followed by its own CRC, low byte first
CRC_RESIDUE = 0xDEBB20E3


def data_bytes(profile, x):
    """User data, metadata and the stored CRC from the information bits of x."""
    count = profile.user_bytes + profile.meta_bytes
    packed = np.packbits(np.asarray(x[:8 * (count + 4)], dtype=np.uint8), bitorder="little")
    return packed[:count].tobytes(), int.from_bytes(packed[count:count + 4].tobytes(), "little")


def crc_register(message, start=CRC_INIT):
    """Raw CRC-32 register after the message, bit by bit, without the final inversion."""
    register = start
    for byte in bytes(message):
        register ^= byte
        for _ in range(8):
            register = (register >> 1) ^ (CRC_POLY if register & 1 else 0)
    return register


_zero_registers = {}


def zero_register(nbytes):
    """Raw register after nbytes zero bytes."""
    if nbytes not in _zero_registers:
        _zero_registers[nbytes] = crc_register(bytes(nbytes))
    return _zero_registers[nbytes]


def zero_crc(nbytes):
    """C0(D), the CRC-32 of D zero bytes: the offset stored by the parity page of a stripe with an
    even number of data pages."""
    return zero_register(nbytes) ^ 0xFFFFFFFF


def zero_residue(nbytes):
    """R0(D), the raw register after D + 4 zero bytes, where a marked codeword ends."""
    return zero_register(nbytes + 4)


def data_count(profile):
    return profile.user_bytes + profile.meta_bytes


def check(profile, x, read0, even=False):
    """(crc_ok, corr_0to1, corr_1to0, data) of a decoded word x against the read bits. With even
    set the stored CRC must carry the offset of a parity page of an even stripe. Without a read
    (read0 None) both correction counts are 0."""
    x = np.asarray(x, dtype=np.uint8)[:profile.n]
    data, stored = data_bytes(profile, x)
    expected = zlib.crc32(data) ^ (zero_crc(len(data)) if even else 0)
    crc_ok = expected == stored
    if read0 is None:
        return crc_ok, 0, 0, data
    read0 = np.asarray(read0, dtype=np.uint8)[:profile.n]
    corr_0to1 = min(int(np.count_nonzero((x == 1) & (read0 == 0))), CORR_MAX)
    corr_1to0 = min(int(np.count_nonzero((x == 0) & (read0 == 1))), CORR_MAX)
    return crc_ok, corr_0to1, corr_1to0, data


post_check = check
