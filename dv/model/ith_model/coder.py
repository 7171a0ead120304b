"""List-free set-partitioning coder: bins of a chunk, and the group decoder."""

import numpy as np

from . import mq

SIGN_CONTEXT = 8
FIRST_REFINEMENT_CONTEXT = 9
LATER_REFINEMENT_CONTEXT = 10


def top_bitplane(magnitude):
    """Top bitplane of a group, or None for an all-zero group."""
    peak = int(np.max(magnitude)) if len(magnitude) else 0
    return peak.bit_length() - 1 if peak else None


def chunk_bins(tree, magnitude, sign, dmax, gmax, r, t):
    """Bins of chunk (r, t): arrays (context, bin, decrement, node) in coding order."""
    nodes = tree.class_nodes[r]
    B = 1 << t
    parent = tree.parent[nodes]
    root = tree.is_root[nodes]
    safe_parent = np.where(root, 0, parent)
    visible = root | (dmax[safe_parent] >= B)
    nodes, root, safe_parent = nodes[visible], root[visible], safe_parent[visible]
    count = len(nodes)
    if count == 0:
        empty = np.zeros(0, dtype=np.int64)
        return empty, empty, empty, empty

    c = magnitude[nodes]
    dm = dmax[nodes]
    gm = gmax[nodes]
    refine = c >= 2 * B
    significant = ~refine & (c >= B)

    context = np.zeros((count, 4), dtype=np.int64)
    value = np.zeros((count, 4), dtype=np.int64)
    valid = np.zeros((count, 4), dtype=bool)
    decrement = np.zeros((count, 4), dtype=np.int64)

    # significance or refinement
    valid[:, 0] = True
    context[:, 0] = np.where(refine, np.where(c < 4 * B, FIRST_REFINEMENT_CONTEXT,
                                              LATER_REFINEMENT_CONTEXT),
                             tree.sig_context[nodes])
    bit = np.where(refine, (c >> t) & 1, significant.astype(np.int64))
    value[:, 0] = bit
    u = c & (B - 1)
    if t >= 1:
        quarter = 1 << (2 * t - 2)
        decrement[:, 0] = np.where(significant, 3 * quarter + 3 * B * u,
                                   np.where(refine, np.where(bit == 1, B * u - quarter,
                                                             3 * quarter - B * u), 0))
    else:
        decrement[:, 0] = np.where(significant, 1, np.where(refine, 1 - bit, 0))

    # sign
    valid[:, 1] = significant
    context[:, 1] = SIGN_CONTEXT
    value[:, 1] = sign[nodes]

    # descendant set
    active = root | (gmax[safe_parent] >= B)
    valid[:, 2] = tree.has_children[nodes] & active & (dm < 2 * B)
    context[:, 2] = tree.desc_context[nodes]
    value[:, 2] = dm >= B

    # grand-descendant set
    valid[:, 3] = tree.has_grandchildren[nodes] & (dm >= B) & (gm < 2 * B)
    context[:, 3] = tree.grand_context[nodes]
    value[:, 3] = gm >= B

    flat = valid.ravel()
    node_column = np.repeat(nodes, 4)
    return (context.ravel()[flat], value.ravel()[flat], decrement.ravel()[flat],
            node_column[flat])


class GroupDecoder:
    """Rebuilds sign and magnitude of a group from its codewords.

    last_chunk is the chunk index of the cut (inclusive, -1 for none), and every
    chunk up to it is whole; max_class skips the codewords of finer classes
    (resolution order only).
    """

    def __init__(self, tree, top, codewords, resolution, last_chunk, max_class=None):
        self.tree = tree
        size = tree.size
        classes = tree.classes
        decoders = [mq.Decoder(data) for data in codewords]
        states = [mq.new_contexts() for _ in codewords]
        parent = tree.parent.tolist()
        root = tree.is_root.tolist()
        has_children = tree.has_children.tolist()
        has_grand = tree.has_grandchildren.tolist()
        sig_context = tree.sig_context.tolist()
        desc_context = tree.desc_context.tolist()
        grand_context = tree.grand_context.tolist()
        class_nodes = [n.tolist() for n in tree.class_nodes]
        if max_class is None:
            max_class = classes - 1

        known = [0] * size
        low = [0] * size
        significant = [False] * size
        negative = [False] * size
        dsig = [False] * size
        gsig = [False] * size
        total = 0
        stopped = last_chunk < 0

        t = top if top is not None else -1
        while not stopped and t >= 0:
            B = 1 << t
            for r in range(classes):
                k = (top - t) * classes + r
                if k > last_chunk:
                    stopped = True
                    break
                if r > max_class:
                    continue
                cw = r if resolution else 0
                decode = decoders[cw].decode
                contexts = states[cw]
                count = 0
                for n in class_nodes[r]:
                    p = parent[n]
                    if not (root[n] or dsig[p]):
                        continue

                    # significance or refinement
                    if significant[n]:
                        if decode(contexts[9 if known[n] < 4 * B else 10]):
                            known[n] |= B
                        low[n] = t
                        fresh = False
                    else:
                        fresh = bool(decode(contexts[sig_context[n]]))
                        if fresh:
                            known[n] = B
                            significant[n] = True
                            low[n] = t
                    count += 1

                    # sign
                    if fresh:
                        negative[n] = bool(decode(contexts[SIGN_CONTEXT]))
                        count += 1

                    # descendant and grand-descendant sets
                    if has_children[n] and (root[n] or gsig[p]) and not dsig[n]:
                        dsig[n] = bool(decode(contexts[desc_context[n]]))
                        count += 1
                    if has_grand[n] and dsig[n] and not gsig[n]:
                        gsig[n] = bool(decode(contexts[grand_context[n]]))
                        count += 1
                total += count
                if k == last_chunk:
                    stopped = True
                    break
            t -= 1

        self.bins = total
        self.known = known
        self.low = low
        self.significant = significant
        self.negative = negative

    def magnitudes(self):
        """Reconstruction at the middle of each known interval, exact at t = 0."""
        out = np.zeros(self.tree.size, dtype=np.int64)
        for n, known in enumerate(self.known):
            if self.significant[n]:
                t = self.low[n]
                out[n] = known + ((1 << (t - 1)) if t >= 1 else 0)
        return out

    def values(self):
        magnitude = self.magnitudes()
        return np.where(np.array(self.negative, dtype=bool), -magnitude, magnitude)
