import json

import numpy as np

Z_SELECT = {64: 0, 128: 1, 256: 2}
Z_OF_SELECT = {0: 64, 1: 128, 2: 256}

PS_HDR_BASE = 0
PS_SOFT_BASE = 64
PS_HARD_BASE = 512

MAX_MB = 20
MAX_NB = 160
MAX_N = 38912
MAX_CIRC = 1024
MAX_HARD_WORDS = 512
MAX_SWEEPS = 16
WORD_MASK = (1 << 72) - 1


def pack_fields(fields):
    """Pack (value, width) pairs, first pair most significant, as a packed struct."""
    word = 0
    for value, width in fields:
        if value < 0 or value >= (1 << width):
            raise ValueError(f"field value {value} does not fit {width} bits")
        word = (word << width) | value
    return word


def unpack_fields(word, widths):
    """Split a packed struct into values, first width most significant."""
    values = []
    shift = sum(widths)
    for width in widths:
        shift -= width
        values.append((word >> shift) & ((1 << width) - 1))
    return values


# header and list word layouts, first field most significant
HDR0_WIDTHS = [7, 8, 13, 10, 11, 8, 8, 5, 2]
HDR1_WIDTHS = [29] + [4] * 8 + [5, 3, 3]
SOFT_ENTRY_WIDTHS = [1, 8, 8]
HARD_CIRC_WIDTHS = [1, 5, 8]


def soft_word(entries):
    """entries: up to four (column, shift, last) in list order; entry 0 is least significant."""
    fields = [(0, 4)]
    padded = list(entries) + [(0, 0, 0)] * (4 - len(entries))
    for column, shift, last in reversed(padded):
        fields += [(int(last), 1), (shift, 8), (column, 8)]
    return pack_fields(fields)


def hard_word(column, pairs, last):
    """pairs: up to four (row, shift); pair 0 is least significant."""
    fields = [(0, 7), (int(last), 1), (column, 8)]
    padded = [(1, row, shift) for row, shift in pairs] + [(0, 0, 0)] * (4 - len(pairs))
    for valid, row, shift in reversed(padded):
        fields += [(valid, 1), (row, 5), (shift, 8)]
    return pack_fields(fields)


def decode_hard_word(word):
    values = unpack_fields(word, [7, 1, 8] + HARD_CIRC_WIDTHS * 4)
    last, column = values[1], values[2]
    pairs = []
    for slot in range(4):
        valid, row, shift = values[3 + 3 * (3 - slot): 6 + 3 * (3 - slot)]
        if valid:
            pairs.append((row, shift))
    return column, pairs, bool(last)


class SparseH:
    """Parity-check matrix as coordinate lists, with a GF(2) product."""

    def __init__(self, rows, cols, shape):
        self.rows = rows
        self.cols = cols
        self.shape = shape

    def __matmul__(self, x):
        x = np.asarray(x, dtype=np.uint8)
        out = np.zeros(self.shape[0], dtype=np.int64)
        np.add.at(out, self.rows, x[self.cols])
        return (out & 1).astype(np.uint8)

    def toarray(self):
        dense = np.zeros(self.shape, dtype=np.uint8)
        dense[self.rows, self.cols] = 1
        return dense


class Profile:
    def __init__(self, z, mb, nb, kb, user_bytes, meta_bytes, base, ms_offset=1, bf_weight=2,
                 sweep_limit=8, thresholds=None, soft_list=None, hard_list=None, name="",
                 generated_by=""):
        self.z = z
        self.mb = mb
        self.nb = nb
        self.kb = kb
        self.user_bytes = user_bytes
        self.meta_bytes = meta_bytes
        self.ms_offset = ms_offset
        self.bf_weight = bf_weight
        self.sweep_limit = sweep_limit
        self.thresholds = list(thresholds) if thresholds is not None else [4] * 8
        self.base = sorted((int(r), int(c), int(s)) for r, c, s in base)
        self.soft_list = [tuple(int(v) for v in e) for e in soft_list] if soft_list else \
            [(r, c, s) for r, c, s in self.base]
        self.hard_list = hard_list if hard_list is not None else self.default_hard_list()
        self.hard_list = [(int(c), [(int(r), int(s)) for r, s in pairs], bool(last))
                          for c, pairs, last in self.hard_list]
        self.name = name
        self.generated_by = generated_by

    # sizes
    @property
    def n(self):
        return self.nb * self.z

    @property
    def m(self):
        return self.mb * self.z

    @property
    def k(self):
        return self.kb * self.z

    @property
    def beats(self):
        return -(-self.n // 512)

    @property
    def hard_words(self):
        return len(self.hard_list)

    @property
    def soft_count(self):
        return len(self.soft_list)

    def column_weights(self):
        weights = np.zeros(self.nb, dtype=int)
        for _, col, _ in self.base:
            weights[col] += 1
        return weights

    def default_hard_list(self):
        by_column = {}
        for row, col, shift in self.base:
            by_column.setdefault(col, []).append((row, shift))
        words = []
        for col in range(self.nb):
            pairs = by_column.get(col, [])
            chunks = [pairs[i:i + 4] for i in range(0, len(pairs), 4)] or [[]]
            for index, chunk in enumerate(chunks):
                words.append((col, chunk, index == len(chunks) - 1))
        return words

    def soft_last_flags(self):
        flags = []
        for index, (row, _, _) in enumerate(self.soft_list):
            nxt = self.soft_list[index + 1][0] if index + 1 < len(self.soft_list) else None
            flags.append(nxt != row)
        return flags

    def check(self):
        """Raise ValueError on a profile that a commit would refuse or that breaks the list rules."""
        if self.z not in Z_SELECT:
            raise ValueError("z must be 64, 128 or 256")
        if not (0 < self.mb <= MAX_MB and 0 < self.nb <= MAX_NB and self.n <= MAX_N):
            raise ValueError("mb, nb or N outside the limits")
        if not 0 < self.kb < self.nb:
            raise ValueError("kb must be in 1 to nb - 1")
        if not 0 < self.soft_count <= MAX_CIRC:
            raise ValueError("soft count outside the limits")
        if not 0 < self.hard_words <= MAX_HARD_WORDS:
            raise ValueError("hard words outside the limits")
        if not 0 < self.sweep_limit <= MAX_SWEEPS:
            raise ValueError("sweep limit outside the limits")
        if any(t <= 0 or t > 15 for t in self.thresholds) or len(self.thresholds) != 8:
            raise ValueError("thresholds must be eight values in 1 to 15")
        if self.k // 8 < self.user_bytes + self.meta_bytes + 4:
            raise ValueError("information part too small for the data and CRC")
        seen = set()
        for row, col, shift in self.base:
            if not (0 <= row < self.mb and 0 <= col < self.nb and 0 <= shift < self.z):
                raise ValueError(f"circulant ({row}, {col}, {shift}) outside the matrix")
            if (row, col) in seen:
                raise ValueError(f"two circulants at ({row}, {col})")
            seen.add((row, col))
        if sorted(self.soft_list) != sorted(self.base):
            raise ValueError("soft list does not hold the base matrix")
        rows_seen = []
        for row, _, _ in self.soft_list:
            if not rows_seen or rows_seen[-1] != row:
                if row in rows_seen:
                    raise ValueError("a layer of the soft list is split")
                rows_seen.append(row)
        from_hard = sorted((r, c, s) for c, pairs, _ in self.hard_list for r, s in pairs)
        if from_hard != self.base:
            raise ValueError("hard list does not hold the base matrix")
        return True

    # store words
    def header_words(self):
        hdr0 = pack_fields([(0, 7), (self.meta_bytes, 8), (self.user_bytes, 13),
                            (self.hard_words, 10), (self.soft_count, 11), (self.kb, 8),
                            (self.nb, 8), (self.mb, 5), (Z_SELECT[self.z], 2)])
        hdr1 = pack_fields([(0, 29)] + [(t, 4) for t in reversed(self.thresholds)] +
                           [(self.sweep_limit, 5), (self.bf_weight, 3), (self.ms_offset, 3)])
        return hdr0, hdr1

    def soft_words(self):
        flags = self.soft_last_flags()
        entries = [(col, shift, last) for (_, col, shift), last in zip(self.soft_list, flags)]
        return [soft_word(entries[i:i + 4]) for i in range(0, len(entries), 4)]

    def hard_words_packed(self):
        return [hard_word(col, pairs, last) for col, pairs, last in self.hard_list]

    def table_words(self):
        """(index, 72-bit word) pairs of the profile table, as the table window stores them."""
        hdr0, hdr1 = self.header_words()
        words = [(PS_HDR_BASE, hdr0), (PS_HDR_BASE + 1, hdr1)]
        words += [(PS_SOFT_BASE + i, w) for i, w in enumerate(self.soft_words())]
        words += [(PS_HARD_BASE + i, w) for i, w in enumerate(self.hard_words_packed())]
        return words

    # matrix
    def h_matrix(self):
        """Sparse H (M x N): check i*Z + r covers bit j*Z + ((r + k) mod Z)."""
        rows, cols = [], []
        lanes = np.arange(self.z)
        for row, col, shift in self.base:
            rows.append(row * self.z + lanes)
            cols.append(col * self.z + (lanes + shift) % self.z)
        return SparseH(np.concatenate(rows), np.concatenate(cols), (self.m, self.n))

    def syndrome(self, x):
        """H x over GF(2) for one codeword or a batch (..., N)."""
        x = np.asarray(x, dtype=np.uint8)
        blocks = x.reshape(x.shape[:-1] + (self.nb, self.z))
        s = np.zeros(x.shape[:-1] + (self.mb, self.z), dtype=np.uint8)
        lanes = np.arange(self.z)
        for row, col, shift in self.base:
            s[..., row, :] ^= blocks[..., col, (lanes + shift) % self.z]
        return s.reshape(x.shape[:-1] + (self.m,))

    # files
    def to_dict(self):
        return {
            "name": self.name,
            "generated_by": self.generated_by,
            "z": self.z, "mb": self.mb, "nb": self.nb, "kb": self.kb,
            "user_bytes": self.user_bytes, "meta_bytes": self.meta_bytes,
            "ms_offset": self.ms_offset, "bf_weight": self.bf_weight,
            "sweep_limit": self.sweep_limit, "thresholds": self.thresholds,
            "base": [list(e) for e in self.base],
            "soft_list": [list(e) for e in self.soft_list],
            "hard_list": [[c, [list(p) for p in pairs], last] for c, pairs, last in self.hard_list],
        }

    @classmethod
    def from_dict(cls, data):
        return cls(z=data["z"], mb=data["mb"], nb=data["nb"], kb=data["kb"],
                   user_bytes=data["user_bytes"], meta_bytes=data["meta_bytes"],
                   base=data["base"], ms_offset=data["ms_offset"], bf_weight=data["bf_weight"],
                   sweep_limit=data["sweep_limit"], thresholds=data["thresholds"],
                   soft_list=data["soft_list"], hard_list=data["hard_list"],
                   name=data.get("name", ""), generated_by=data.get("generated_by", ""))

    def save(self, path):
        with open(path, "w") as handle:
            handle.write(self.dumps())

    def dumps(self):
        data = self.to_dict()
        # one list entry per line keeps the files readable and their diffs short
        lines = ["{" + f"{json.dumps('generated_by')}: {json.dumps(data.pop('generated_by'))},"]
        keys = list(data)
        for index, key in enumerate(keys):
            value = data[key]
            comma = "," if index < len(keys) - 1 else ""
            if isinstance(value, list) and value and isinstance(value[0], list):
                lines.append(f"  {json.dumps(key)}: [")
                for item_index, item in enumerate(value):
                    item_comma = "," if item_index < len(value) - 1 else ""
                    lines.append(f"    {json.dumps(item)}{item_comma}")
                lines.append(f"  ]{comma}")
            else:
                lines.append(f"  {json.dumps(key)}: {json.dumps(value)}{comma}")
        lines.append("}")
        return "\n".join(lines) + "\n"

    @classmethod
    def load(cls, path):
        with open(path) as handle:
            return cls.from_dict(json.load(handle))

    def copy(self):
        return Profile.from_dict(json.loads(json.dumps(self.to_dict())))


def tanner_adjacency(profile):
    """Neighbour lists of the lifted Tanner graph; variables are 0..N-1, checks N..N+M-1."""
    h = profile.h_matrix()
    n, m = profile.n, profile.m
    src = np.concatenate([h.cols, h.rows + n])
    dst = np.concatenate([h.rows + n, h.cols])
    order = np.argsort(src, kind="stable")
    src, dst = src[order], dst[order]
    start = np.searchsorted(src, np.arange(n + m + 1))
    return start, dst


def girth(profile, limit=20):
    """Exact girth of the lifted Tanner graph, or 0 when no cycle is shorter than limit.

    By the quasi-cyclic symmetry a breadth-first search from one variable of every block column
    meets every cycle, because each cycle passes through a variable node.
    """
    start, neighbour = tanner_adjacency(profile)
    degree = np.diff(start)
    total = len(start) - 1
    best = limit
    for col in range(profile.nb):
        source = col * profile.z
        dist = np.full(total, -1, dtype=np.int64)
        parent = np.full(total, -1, dtype=np.int64)
        dist[source] = 0
        frontier = np.array([source])
        depth = 0
        while frontier.size and 2 * (depth + 1) < best:
            counts = degree[frontier]
            origin = np.repeat(frontier, counts)
            offsets = np.arange(counts.sum()) - np.repeat(np.cumsum(counts) - counts, counts)
            target = neighbour[np.repeat(start[frontier], counts) + offsets]
            keep = target != parent[origin]
            origin, target = origin[keep], target[keep]
            seen = dist[target] >= 0
            if seen.any():
                best = min(best, int(depth + dist[target[seen]].min() + 1))
            fresh_target = target[~seen]
            fresh_origin = origin[~seen]
            unique, first = np.unique(fresh_target, return_index=True)
            if unique.size < fresh_target.size:
                best = min(best, 2 * (depth + 1))
            dist[unique] = depth + 1
            parent[unique] = fresh_origin[first]
            frontier = unique
            depth += 1
    return best if best < limit else 0
