"""Systematic encoder: data layout with CRC-32, then parity."""

import zlib

import numpy as np


def info_bits(profile, user, meta):
    """Information part: user bytes, metadata, CRC-32 of both (low byte first), zero fill."""
    user = bytes(user)
    meta = bytes(meta)
    if len(user) != profile.user_bytes or len(meta) != profile.meta_bytes:
        raise ValueError("user or metadata length differs from the profile")
    data = user + meta
    data += zlib.crc32(data).to_bytes(4, "little")
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")
    out = np.zeros(profile.k, dtype=np.uint8)
    out[:bits.size] = bits
    return out


def is_dual_diagonal(profile):
    """True when the parity part is the weight-3 column followed by a staircase of identities."""
    kb, mb = profile.kb, profile.mb
    if profile.nb - kb != mb:
        return False
    parity = sorted((r, c - kb, s) for r, c, s in profile.base if c >= kb)
    first = [(r, s) for r, c, s in parity if c == 0]
    if len(first) != 3:
        return False
    rows = [r for r, _ in first]
    shifts = dict(first)
    if rows[0] != 0 or rows[2] != mb - 1 or not 0 < rows[1] < mb - 1:
        return False
    if shifts[0] != shifts[mb - 1] or shifts[rows[1]] != 0:
        return False
    expected = [(p - 1, p, 0) for p in range(1, mb)] + [(p, p, 0) for p in range(1, mb)]
    return sorted((r, c, s) for r, c, s in parity if c > 0) == sorted(expected)


def _rotate(block, shift):
    """Circulant product: out[r] = block[(r + shift) mod Z]."""
    return np.roll(block, -shift, axis=-1)


def _info_syndrome(profile, info):
    z = profile.z
    blocks = info.reshape(profile.kb, z)
    lam = np.zeros((profile.mb, z), dtype=np.uint8)
    for row, col, shift in profile.base:
        if col < profile.kb:
            lam[row] ^= _rotate(blocks[col], shift)
    return lam


def _parity_dual_diagonal(profile, lam):
    z, mb, kb = profile.z, profile.mb, profile.kb
    first = {r: s for r, c, s in profile.base if c == kb}
    middle = [r for r in first if 0 < r < mb - 1][0]
    top = first[0]
    parity = np.zeros((mb, z), dtype=np.uint8)

    # column 0 of the parity part is the sum of every row's information syndrome
    p0 = np.bitwise_xor.reduce(lam, axis=0)
    parity[0] = p0
    parity[1] = lam[0] ^ _rotate(p0, top)
    for row in range(1, mb - 1):
        parity[row + 1] = lam[row] ^ parity[row] ^ (p0 if row == middle else 0)
    return parity


class GaussEncoder:
    """Parity by elimination over GF(2), for profiles without the dual-diagonal part."""

    def __init__(self, profile):
        dense = profile.h_matrix().toarray()
        k = profile.k
        self.k = k
        parity_part = dense[:, k:]
        info_part = dense[:, :k]
        m, p = parity_part.shape
        augmented = np.concatenate([parity_part, np.eye(m, dtype=np.uint8)], axis=1)
        packed = np.packbits(augmented, axis=1)
        pivots = []
        row = 0
        for col in range(p):
            byte, bit = divmod(col, 8)
            mask = 0x80 >> bit
            candidates = np.flatnonzero(packed[row:, byte] & mask)
            if candidates.size == 0:
                continue
            pivot = row + candidates[0]
            packed[[row, pivot]] = packed[[pivot, row]]
            hits = np.flatnonzero(packed[:, byte] & mask)
            hits = hits[hits != row]
            packed[hits] ^= packed[row]
            pivots.append(col)
            row += 1
            if row == m:
                break
        if len(pivots) != p:
            raise ValueError("the parity part of H is singular")
        reduced = np.unpackbits(packed, axis=1)[:, :p + m]
        # rows 0..p-1 give parity bit pivots[i] = transform[i] . (H_info s)
        self.transform = reduced[:p, p:]
        self.check_rows = reduced[p:, p:]
        self.info_part = info_part
        self.pivots = pivots

    def parity(self, info):
        lam = (self.info_part.astype(np.int64) @ info) & 1
        if self.check_rows.size and ((self.check_rows.astype(np.int64) @ lam) & 1).any():
            raise ValueError("no codeword holds this information part")
        bits = (self.transform.astype(np.int64) @ lam) & 1
        out = np.zeros(len(self.pivots), dtype=np.uint8)
        out[self.pivots] = bits
        return out


_gauss_cache = {}


def encode_info(profile, info):
    info = np.asarray(info, dtype=np.uint8)
    if is_dual_diagonal(profile):
        parity = _parity_dual_diagonal(profile, _info_syndrome(profile, info)).reshape(-1)
    else:
        key = id(profile)
        if key not in _gauss_cache:
            _gauss_cache[key] = GaussEncoder(profile)
        parity = _gauss_cache[key].parity(info)
    return np.concatenate([info, parity]).astype(np.uint8)


def encode(profile, user, meta):
    """Codeword bits (N,) of the user data and metadata."""
    x = encode_info(profile, info_bits(profile, user, meta))
    if not check(profile, x):
        raise AssertionError("encoded word fails H x = 0")
    return x


def check(profile, x):
    """True when H x = 0."""
    return not profile.syndrome(x).any()


def random_codeword(profile, rng):
    user = rng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
    meta = rng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
    return encode(profile, user, meta), user, meta
