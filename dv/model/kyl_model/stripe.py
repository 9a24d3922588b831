"""Stripes of cross-page parity: data pages of random data, the parity page as their XOR, and every
member read through the threshold-voltage channel of its own die."""

import numpy as np

from . import channel, crc, encoder

_sigmas = {}


def sigma_of(rber):
    if rber not in _sigmas:
        _sigmas[rber] = channel.sigma_for_rber(rber)
    return _sigmas[rber]


class Member:
    """One codeword of a stripe: a data page (user and meta set) or the parity page."""

    def __init__(self, index, x, user=None, meta=None, even=False):
        self.index = index
        self.x = x
        self.user = user
        self.meta = meta
        self.even = even
        self.reads = None
        self.rber = None

    @property
    def parity_page(self):
        return self.user is None


class Stripe:
    def __init__(self, profile, data_pages, seed, rbers=None):
        """data_pages codewords of random data and their parity page, the last member. rbers, one
        per member, gives the raw bit error rate of each member's die for its reads."""
        if data_pages < 1:
            raise ValueError("a stripe has at least one data page")
        self.profile = profile
        self.seed = seed
        rng = np.random.default_rng([seed, 0x5354])
        self.members = []
        parity = np.zeros(profile.n, dtype=np.uint8)
        for index in range(data_pages):
            x, user, meta = encoder.random_codeword(profile, rng)
            self.members.append(Member(index, x, user, meta))
            parity ^= x
        self.even = data_pages % 2 == 0
        self.members.append(Member(data_pages, parity, even=self.even))
        self.check_parity_page()
        if rbers is not None:
            if len(rbers) != len(self.members):
                raise ValueError("one error rate per member")
            for member, rber in zip(self.members, rbers):
                member.rber = rber
                member.reads = self.sense(member.index, rber)

    @property
    def data_pages(self):
        return len(self.members) - 1

    @property
    def parity(self):
        return self.members[-1]

    def check_parity_page(self):
        """The parity page is a codeword, and its CRC carries the offset of its byte count
        exactly when the stripe has an even number of data pages."""
        x = self.parity.x
        if not encoder.check(self.profile, x):
            raise AssertionError("the parity page fails H x = 0")
        plain = crc.check(self.profile, x, None)[0]
        marked = crc.check(self.profile, x, None, even=True)[0]
        offset = crc.zero_crc(crc.data_count(self.profile))
        if self.even and not marked:
            raise AssertionError("the parity page of an even stripe lacks the CRC offset")
        if not self.even and not plain:
            raise AssertionError("the parity page of an odd stripe fails its CRC")
        if offset and plain == marked:
            raise AssertionError("the parity page passes both checks")

    def sense(self, index, rber, draw=0):
        """Three sensings of member index on a die of the given raw bit error rate. The cells of a
        member depend on the stripe's seed, the member and draw, so a member read on two dies
        sees independent noise."""
        cells = channel.NandChannel(sigma=sigma_of(rber), seed=(self.seed * 64 + index) * 16 + draw)
        cells.program(self.members[index].x)
        return cells.soft_reads()

    def xor_of_others(self, index):
        """The XOR of every member but one, which equals that member."""
        out = np.zeros(self.profile.n, dtype=np.uint8)
        for member in self.members:
            if member.index != index:
                out ^= member.x
        return out
