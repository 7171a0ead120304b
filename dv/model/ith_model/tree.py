"""Group tree: bands, classes, parents, children and max-magnitude maps."""

import functools
import math

import numpy as np

from .transform import band_lengths, position_level


def clog2(n):
    return 0 if n <= 1 else math.ceil(math.log2(n))


def legal_levels(bands):
    """Largest Ls for a band count."""
    return min(5, int(math.floor(math.log2(bands)))) if bands >= 1 else 0


class GroupTree:
    """Static structure of a group for (NB, Ls, Lxy); nodes are group addresses."""

    def __init__(self, bands, ls, lxy):
        if ls > legal_levels(bands) or lxy > 3 or lxy < 0 or ls < 0:
            raise ValueError('illegal levels Ls=%d Lxy=%d for NB=%d' % (ls, lxy, bands))
        self.bands, self.ls, self.lxy = bands, ls, lxy
        self.size = 64 * bands
        self.classes = (ls + 1) * (lxy + 1)

        # spectral bands in Mallat order
        self.band_size = band_lengths(bands, ls)
        self.band_offset = list(np.cumsum([0] + self.band_size[:-1]))
        band_of_index = np.repeat(np.arange(ls + 1), self.band_size)
        index_in_band = np.arange(bands) - np.repeat(self.band_offset, self.band_size)

        # spatial level and class of each local position
        level = np.array([[position_level(max(y, x), lxy) for x in range(8)]
                          for y in range(8)])
        ll = np.array([[max(y, x) < (8 >> lxy) for x in range(8)] for y in range(8)])
        spatial = np.where(ll, 0, lxy + 1 - level)

        address = np.arange(self.size)
        k = address >> 6
        y = (address >> 3) & 7
        x = address & 7
        self.s = band_of_index[k]
        self.q = spatial[y, x]
        self.klass = self.q * (ls + 1) + self.s
        self.is_ll = ll[y, x]

        # parents
        parent = np.full(self.size, -1, dtype=np.int64)
        detail = ~self.is_ll
        fine = detail & (level[y, x] < lxy)
        parent[fine] = (k[fine] << 6) + ((y[fine] >> 1) << 3) + (x[fine] >> 1)
        top = detail & (level[y, x] == lxy)
        m = 8 >> lxy
        parent[top] = (k[top] << 6) + ((y[top] % m) << 3) + (x[top] % m)
        spectral = self.is_ll & (self.s >= 1)
        b = self.s[spectral]
        i = index_in_band[k[spectral]]
        parent_band = b - 1
        parent_size = np.array(self.band_size)[parent_band]
        parent_index = np.where(b == 1, i, np.minimum(i >> 1, parent_size - 1))
        parent_k = np.array(self.band_offset)[parent_band] + parent_index
        parent[spectral] = (parent_k << 6) + (address[spectral] & 63)
        self.parent = parent
        self.is_root = parent < 0

        has_children = np.zeros(self.size, dtype=bool)
        has_children[parent[parent >= 0]] = True
        self.has_children = has_children
        has_grandchildren = np.zeros(self.size, dtype=bool)
        child_parent = parent[(parent >= 0)]
        with_children = has_children[np.nonzero(parent >= 0)[0]]
        has_grandchildren[child_parent[with_children]] = True
        self.has_grandchildren = has_grandchildren

        # contexts
        qc = np.minimum(self.q, 3)
        self.sig_context = 2 * qc + (self.s != 0)
        self.desc_context = 11 + qc
        self.grand_context = 15 + qc

        # nodes of each class in address order
        self.class_nodes = [np.nonzero(self.klass == r)[0] for r in range(self.classes)]
        self.class_count = [len(n) for n in self.class_nodes]
        self.class_width = [clog2(n) + 8 for n in self.class_count]
        self.quality_width = clog2(64 * bands) + 8

    def children_by_rule(self):
        """Children of every node built from the parent-side rules, for checking."""
        children = [[] for _ in range(self.size)]
        m = 8 >> self.lxy
        sizes, offsets = self.band_size, self.band_offset
        for a in range(self.size):
            k, y, x = a >> 6, (a >> 3) & 7, a & 7
            if self.is_ll[a]:
                if self.lxy > 0:
                    for yy, xx in ((y, x + m), (y + m, x), (y + m, x + m)):
                        children[a].append((k << 6) + (yy << 3) + xx)
                b = int(self.s[a])
                i = k - offsets[b]
                if b < self.ls:
                    if b == 0:
                        kids = [i] if i < sizes[1] else []
                    else:
                        kids = [j for j in (2 * i, 2 * i + 1) if j < sizes[b + 1]]
                        if sizes[b + 1] == 2 * sizes[b] + 1 and i == sizes[b] - 1:
                            kids.append(2 * i + 2)
                    for j in kids:
                        children[a].append(((offsets[b + 1] + j) << 6) + (y << 3) + x)
            else:
                level = position_level(max(y, x), self.lxy)
                if level >= 2:
                    for yy in (2 * y, 2 * y + 1):
                        for xx in (2 * x, 2 * x + 1):
                            children[a].append((k << 6) + (yy << 3) + xx)
        return children

    def node_records(self, negative, magnitude):
        """Per node (address, sign, magnitude, nbits(dmax), nbits(gmax)), as a lane bank
        receives them."""
        magnitude = np.asarray(magnitude, dtype=np.int64)
        dmax, gmax = self.max_maps(magnitude)
        return [(a, int(negative[a]) & int(magnitude[a] > 0), int(magnitude[a]),
                 int(dmax[a]).bit_length(), int(gmax[a]).bit_length())
                for a in range(self.size)]

    def max_maps(self, magnitude):
        """dmax and gmax of every node for magnitudes [64 NB]."""
        magnitude = np.asarray(magnitude, dtype=np.int64)
        dmax = np.zeros(self.size, dtype=np.int64)
        gmax = np.zeros(self.size, dtype=np.int64)
        for r in range(self.classes - 1, 0, -1):
            nodes = self.class_nodes[r]
            nodes = nodes[~self.is_root[nodes]]
            parents = self.parent[nodes]
            np.maximum.at(dmax, parents, np.maximum(magnitude[nodes], dmax[nodes]))
            np.maximum.at(gmax, parents, dmax[nodes])
        return dmax, gmax


@functools.lru_cache(maxsize=64)
def group_tree(bands, ls, lxy):
    return GroupTree(bands, ls, lxy)
