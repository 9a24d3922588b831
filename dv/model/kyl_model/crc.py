"""Post-decode check: CRC-32 of the data and correction counts against the sense-0 read."""

import zlib

import numpy as np

CORR_MAX = 65535


def data_bytes(profile, x):
    """User data, metadata and the stored CRC from the information bits of x."""
    count = profile.user_bytes + profile.meta_bytes
    packed = np.packbits(np.asarray(x[:8 * (count + 4)], dtype=np.uint8), bitorder="little")
    return packed[:count].tobytes(), int.from_bytes(packed[count:count + 4].tobytes(), "little")


def check(profile, x, read0):
    """(crc_ok, corr_0to1, corr_1to0, data) of a decoded word x against the read bits."""
    x = np.asarray(x, dtype=np.uint8)[:profile.n]
    read0 = np.asarray(read0, dtype=np.uint8)[:profile.n]
    data, stored = data_bytes(profile, x)
    crc_ok = zlib.crc32(data) == stored
    corr_0to1 = min(int(np.count_nonzero((x == 1) & (read0 == 0))), CORR_MAX)
    corr_1to0 = min(int(np.count_nonzero((x == 0) & (read0 == 1))), CORR_MAX)
    return crc_ok, corr_0to1, corr_1to0, data


post_check = check
