# ============================================================================
# ldpc_code.py : team-made QC-LDPC codes, encoder and table image
# ============================================================================
"""The codes have a circulant of 127 and 59 block columns. The information
columns come first. Layer r holds the parity column of its own index and, for
r > 0, the parity column before it, both with shift 0, so the parity part is
block dual-diagonal and encoding is an accumulation over the layers. Check row
j of a circulant with shift s connects to bit (j + s) mod 127 of its column."""

import numpy as np

CIRC         = 127
BLOCK_COLS   = 59
FULL_LEN     = CIRC * BLOCK_COLS          # 7,493
PUNCTURED    = 5
CODE_LEN     = FULL_LEN - PUNCTURED       # 7,488
MAX_PER_LAYER = 40
MAX_PER_RATE  = 440
TABLE_STRIDE  = 512

LAYERS    = {0: 35, 1: 23, 2: 11}
INFO_COLS = {rate: BLOCK_COLS - layers for rate, layers in LAYERS.items()}
INFO_BITS = {rate: cols * CIRC for rate, cols in INFO_COLS.items()}

# Information column degree of the regular tables
INFO_DEGREE = {0: 6, 1: 5, 2: 4}

SEED = 0x1DC0


# ============================================================================
# Construction
# ============================================================================
def _draw_layers(num_layers, info_cols, degree, rng, parity_weight):
    weight = np.array(parity_weight, dtype=float)
    columns = {}
    for col in range(info_cols):
        order = rng.permutation(num_layers)
        chosen = sorted(order, key=lambda layer: weight[layer])[:degree]
        for layer in chosen:
            weight[layer] += 1
        columns[col] = sorted(int(layer) for layer in chosen)
    return columns


def _draw_dense(num_layers, info_cols, parity_weight, rng):
    """Every layer filled to exactly MAX_PER_LAYER circulants."""
    columns = {col: [] for col in range(info_cols)}
    for layer in range(num_layers):
        room = MAX_PER_LAYER - parity_weight[layer]
        for col in sorted(rng.permutation(info_cols)[:room]):
            columns[int(col)].append(layer)
    return columns


def _assign_shifts(cells, rng):
    """Shift per (layer, column), greedily avoiding 4-cycles."""
    shift = {}
    by_layer = {}
    by_col = {}
    for layer, col in cells:
        if (layer, col) in shift:
            continue
        counts = np.zeros(CIRC, dtype=int)
        for other_layer in by_col.get(col, []):
            for other_col in by_layer.get(layer, []):
                if (other_layer, other_col) in shift:
                    bad = (shift[(layer, other_col)] - shift[(other_layer, other_col)]
                           + shift[(other_layer, col)]) % CIRC
                    counts[bad] += 1
        best = np.flatnonzero(counts == counts.min())
        shift[(layer, col)] = int(rng.choice(best))
        by_layer.setdefault(layer, []).append(col)
        by_col.setdefault(col, []).append(layer)
    return shift


class LdpcCode:
    """One rate of the code family."""

    def __init__(self, rate, dense=False, seed=SEED, punctured=None):
        self.rate = rate
        self.num_layers = LAYERS[rate]
        self.info_cols = INFO_COLS[rate]
        self.info_bits = INFO_BITS[rate]
        rng = np.random.default_rng([seed, rate, int(dense)])

        parity_weight = [1 if layer == 0 else 2 for layer in range(self.num_layers)]
        if dense:
            columns = _draw_dense(self.num_layers, self.info_cols, parity_weight, rng)
        else:
            columns = _draw_layers(self.num_layers, self.info_cols,
                                   INFO_DEGREE[rate], rng, parity_weight)

        # Parity staircase at shift 0
        fixed = {}
        for layer in range(self.num_layers):
            fixed[(layer, self.info_cols + layer)] = 0
            if layer:
                fixed[(layer, self.info_cols + layer - 1)] = 0

        cells = [(layer, col) for col, layers in columns.items() for layer in layers]
        cells = list(fixed) + [cells[i] for i in rng.permutation(len(cells))]
        shift = dict(fixed)
        shift.update({key: value for key, value in _assign_shifts(cells, rng).items()
                      if key not in fixed})

        self.layers = []
        for layer in range(self.num_layers):
            row = sorted((col, shift[(l, col)]) for (l, col) in shift if l == layer)
            self.layers.append(row)

        # Punctured bits are the first parity bits unless the decoder says otherwise
        if punctured is None:
            start = self.info_cols * CIRC
            punctured = list(range(start, start + PUNCTURED))
        self.punctured = np.array(sorted(punctured), dtype=int)
        keep = np.ones(FULL_LEN, dtype=bool)
        keep[self.punctured] = False
        self.kept = np.flatnonzero(keep)
        self.check()

    # ------------------------------------------------------------------------
    def check(self):
        total = sum(len(row) for row in self.layers)
        assert total <= MAX_PER_RATE, total
        for row in self.layers:
            assert len(row) <= MAX_PER_LAYER
            cols = [col for col, _ in row]
            assert len(set(cols)) == len(cols)

    @property
    def circulants(self):
        return sum(len(row) for row in self.layers)

    def four_cycles(self):
        count = 0
        for a in range(self.num_layers):
            row_a = dict(self.layers[a])
            for b in range(a + 1, self.num_layers):
                row_b = dict(self.layers[b])
                common = sorted(set(row_a) & set(row_b))
                for i, c1 in enumerate(common):
                    for c2 in common[i + 1:]:
                        if (row_a[c1] - row_a[c2] + row_b[c2] - row_b[c1]) % CIRC == 0:
                            count += 1
        return count

    # ------------------------------------------------------------------------
    def parity_check_matrix(self):
        h = np.zeros((self.num_layers * CIRC, FULL_LEN), dtype=np.uint8)
        rows = np.arange(CIRC)
        for layer, row in enumerate(self.layers):
            for col, shift in row:
                h[layer * CIRC + rows, col * CIRC + (rows + shift) % CIRC] = 1
        return h

    def syndrome(self, full_bits):
        """Per-layer syndrome words of a 7,493-bit word."""
        bits = np.asarray(full_bits, dtype=np.uint8).reshape(BLOCK_COLS, CIRC)
        out = np.zeros((self.num_layers, CIRC), dtype=np.uint8)
        for layer, row in enumerate(self.layers):
            for col, shift in row:
                out[layer] ^= np.roll(bits[col], -shift)
        return out

    def encode_full(self, info):
        info = np.asarray(info, dtype=np.uint8)
        assert info.size == self.info_bits
        blocks = np.zeros((BLOCK_COLS, CIRC), dtype=np.uint8)
        blocks[:self.info_cols] = info.reshape(self.info_cols, CIRC)
        previous = np.zeros(CIRC, dtype=np.uint8)
        for layer, row in enumerate(self.layers):
            acc = previous.copy() if layer else np.zeros(CIRC, dtype=np.uint8)
            for col, shift in row:
                if col < self.info_cols:
                    acc ^= np.roll(blocks[col], -shift)
            blocks[self.info_cols + layer] = acc
            previous = acc
        return blocks.reshape(-1)

    def encode(self, info):
        """7,488 transmitted bits of one codeword, information first."""
        return self.encode_full(info)[self.kept]

    def depuncture(self, llr):
        """7,493 LLRs with zero at the punctured positions."""
        full = np.zeros(FULL_LEN, dtype=np.asarray(llr).dtype)
        full[self.kept] = llr
        return full

    # ------------------------------------------------------------------------
    def table_entries(self):
        """32-bit table words in layer order."""
        words = []
        for layer, row in enumerate(self.layers):
            for index, (col, shift) in enumerate(row):
                word = shift | col << 8
                if index == len(row) - 1:
                    word |= 1 << 16
                words.append(word)
        words[-1] |= 1 << 17
        return words

    @staticmethod
    def parse_entries(words):
        layers = [[]]
        for word in words:
            layers[-1].append(((word >> 8) & 0x3F, word & 0x7F))
            if word >> 17 & 1:
                break
            if word >> 16 & 1:
                layers.append([])
        return layers


def table_image(codes):
    """2,048 linear words for TBL_LDPC0/1, one 512-word slot per rate."""
    image = np.zeros(3 * TABLE_STRIDE, dtype=np.uint32)
    for code in codes:
        words = code.table_entries()
        image[code.rate * TABLE_STRIDE:code.rate * TABLE_STRIDE + len(words)] = words
    out = np.zeros(2048, dtype=np.uint32)
    out[:image.size] = image
    return out


def standard_codes(dense_08=False):
    return [LdpcCode(0), LdpcCode(1), LdpcCode(2, dense=dense_08)]


# ============================================================================
# Floating-point layered min-sum decoder for self-checks
# ============================================================================
def decode_minsum(code, llr, max_iters=30, offset=0.0, scale=0.75):
    """Returns (full hard bits, converged, iterations)."""
    app = code.depuncture(np.asarray(llr, dtype=float)).reshape(BLOCK_COLS, CIRC).copy()
    check = [np.zeros((len(row), CIRC)) for row in code.layers]
    for iteration in range(1, max_iters + 1):
        for layer, row in enumerate(code.layers):
            gathered = np.array([np.roll(app[col], -shift) for col, shift in row])
            q = gathered - check[layer]
            mag = np.abs(q)
            sign = np.where(q < 0, -1.0, 1.0)
            order = np.argsort(mag, axis=0)
            min1 = np.take_along_axis(mag, order[:1], axis=0)[0]
            min2 = np.take_along_axis(mag, order[1:2], axis=0)[0]
            prod = np.prod(sign, axis=0)
            new = np.where(np.arange(len(row))[:, None] == order[0][None, :], min2, min1)
            new = scale * np.maximum(new - offset, 0.0) * prod * sign
            check[layer] = new
            for index, (col, shift) in enumerate(row):
                app[col] = np.roll(q[index] + new[index], shift)
        hard = (app.reshape(-1) < 0).astype(np.uint8)
        if not code.syndrome(hard).any():
            return hard, True, iteration
    return hard, False, max_iters
