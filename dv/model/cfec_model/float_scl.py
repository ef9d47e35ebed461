import numpy as np

from .code import FROZEN, INFO, PARITY


def f_exact(a, b):
    """2 atanh(tanh(a/2) tanh(b/2)) in a form that does not overflow."""
    sign = np.sign(a) * np.sign(b)
    base = sign * np.minimum(np.abs(a), np.abs(b))
    return base + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(np.exp(-np.abs(a - b)))


def path_penalty(llr, bit):
    """-log P(bit | llr): log(1 + exp(-(1 - 2 bit) llr))."""
    signed = np.where(bit != 0, -llr, llr)
    return np.logaddexp(0.0, -signed)


class FloatListDecoder:
    """LLR-domain CA-SCL with exact f and the exact path metric, batched over frames."""

    def __init__(self, kinds, paths=8):
        self.kinds = np.asarray(kinds)
        self.n = len(self.kinds)
        self.log2n = self.n.bit_length() - 1
        self.paths = paths

    def decode(self, channel):
        channel = np.asarray(channel, dtype=np.float32)
        batch, n, paths = channel.shape[0], self.n, self.paths
        rows = np.arange(batch)[:, None]
        identity = np.broadcast_to(np.arange(paths), (batch, paths))
        metric = np.zeros((batch, paths), dtype=np.float64)
        live = np.zeros((batch, paths), dtype=bool)
        live[:, 0] = True
        register = np.zeros((batch, paths, 5), dtype=np.uint8)
        history = []

        # per stage storage with a row pointer per path (lazy copy)
        llr = [None] * (self.log2n + 1)
        llr_row = [None] * (self.log2n + 1)
        bits = [None] * (self.log2n + 1)
        bits_row = [None] * (self.log2n + 1)

        def read_llr(stage):
            if stage == self.log2n:
                return channel[:, None, :]
            return llr[stage][rows, llr_row[stage]]

        for index in range(n):
            start = self.log2n if index == 0 else (index ^ (index - 1)).bit_length()
            for stage in range(start, 0, -1):
                parent = read_llr(stage)
                half = 1 << (stage - 1)
                left, right = parent[..., :half], parent[..., half:]
                if stage == start and index != 0:
                    partial = bits[stage - 1][rows, bits_row[stage - 1]]
                    values = right + np.where(partial != 0, -left, left)
                else:
                    values = f_exact(left, right)
                llr[stage - 1] = np.broadcast_to(values, (batch, paths, half)).astype(np.float32)
                llr_row[stage - 1] = identity
            value = llr[0][:, :, 0].astype(np.float64)

            register = np.roll(register, -1, axis=2)
            kind = self.kinds[index]
            parent = identity
            if kind == INFO:
                candidate = np.concatenate([metric + path_penalty(value, 0),
                                            metric + path_penalty(value, 1)], axis=1)
                valid = np.concatenate([live, live], axis=1)
                candidate = np.where(valid, candidate, np.inf)
                order = np.argsort(candidate, axis=1, kind="stable")[:, :paths]
                live = np.take_along_axis(valid, order, axis=1)
                parent = order % paths
                decided = (order // paths).astype(np.uint8)
                metric = np.where(live, np.take_along_axis(candidate, order, axis=1), 0.0)
                register = register[rows, parent]
                for stage in range(self.log2n):
                    if llr_row[stage] is not None:
                        llr_row[stage] = llr_row[stage][rows, parent]
                    if bits_row[stage] is not None:
                        bits_row[stage] = bits_row[stage][rows, parent]
                register[:, :, 0] ^= decided
            elif kind == PARITY:
                decided = register[:, :, 0].copy()
                metric = metric + np.where(live, path_penalty(value, decided), 0.0)
            else:
                decided = np.zeros((batch, paths), dtype=np.uint8)
                metric = metric + np.where(live, path_penalty(value, 0), 0.0)
            history.append((parent, decided))

            # partial sums up the tree while this index closes right children
            beta = decided[:, :, None]
            stage = 0
            position = index
            while position & 1:
                beta = np.concatenate([bits[stage][rows, bits_row[stage]] ^ beta, beta], axis=2)
                bits[stage] = None
                bits_row[stage] = None
                stage += 1
                position >>= 1
            if stage < self.log2n:
                bits[stage] = beta
                bits_row[stage] = identity

        u = np.zeros((batch, paths, n), dtype=np.uint8)
        slot = identity
        for index in range(n - 1, -1, -1):
            parent, decided = history[index]
            u[:, :, index] = np.take_along_axis(decided, slot, axis=1)
            slot = np.take_along_axis(parent, slot, axis=1)
        return {"u": u, "metric": metric, "live": live}
