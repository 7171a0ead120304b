import numpy as np
import pytest

from ith_model import transform as T
from ith_model.tree import GroupTree, group_tree, legal_levels


def spectral_parent_counts(bands, ls):
    """Parents of every spectral index from the children rules alone."""
    sizes = T.band_lengths(bands, ls)
    offsets = np.cumsum([0] + sizes[:-1])
    counts = np.zeros(bands, dtype=int)
    for b in range(ls):
        for i in range(sizes[b]):
            if b == 0:
                kids = [i] if i < sizes[1] else []
            else:
                kids = [j for j in (2 * i, 2 * i + 1) if j < sizes[b + 1]]
                if sizes[b + 1] == 2 * sizes[b] + 1 and i == sizes[b] - 1:
                    kids.append(2 * i + 2)
            for j in kids:
                counts[offsets[b + 1] + j] += 1
    return counts, sizes


def test_every_spectral_index_has_one_parent():
    for bands in range(1, 257):
        for ls in range(legal_levels(bands) + 1):
            counts, sizes = spectral_parent_counts(bands, ls)
            assert (counts[:sizes[0]] == 0).all()
            assert (counts[sizes[0]:] == 1).all(), (bands, ls)


def test_model_spectral_parents_follow_the_rules():
    for bands in range(1, 257):
        for ls in range(legal_levels(bands) + 1):
            sizes = T.band_lengths(bands, ls)
            offsets = np.cumsum([0] + sizes[:-1])
            expected = np.full(bands, -1)
            for b in range(ls):
                for i in range(sizes[b]):
                    kids = [i] if b == 0 and i < sizes[1] else []
                    if b > 0:
                        kids = [j for j in (2 * i, 2 * i + 1) if j < sizes[b + 1]]
                        if sizes[b + 1] == 2 * sizes[b] + 1 and i == sizes[b] - 1:
                            kids.append(2 * i + 2)
                    for j in kids:
                        expected[offsets[b + 1] + j] = offsets[b] + i
            tree = GroupTree(bands, ls, 0)
            parent = tree.parent[np.arange(bands) << 6]
            assert np.array_equal(np.where(parent < 0, -1, parent >> 6), expected), (bands, ls)


def check_tree(tree):
    children = tree.children_by_rule()
    counts = np.zeros(tree.size, dtype=int)
    for node, kids in enumerate(children):
        for kid in kids:
            counts[kid] += 1
            assert tree.parent[kid] == node
            assert tree.klass[kid] > tree.klass[node]
    assert (counts[tree.is_root] == 0).all()
    assert (counts[~tree.is_root] == 1).all()
    assert sum(tree.class_count) == tree.size
    assert tree.classes == (tree.ls + 1) * (tree.lxy + 1)


@pytest.mark.parametrize('bands', [200, 224, 242])
def test_uneven_bands_at_five_levels(bands):
    for lxy in range(4):
        check_tree(GroupTree(bands, 5, lxy))


@pytest.mark.parametrize('bands', [1, 2, 3, 5, 8, 17, 31, 33, 64, 100, 129, 256])
def test_every_level_pair(bands):
    for ls in range(legal_levels(bands) + 1):
        for lxy in range(4):
            check_tree(GroupTree(bands, ls, lxy))


def test_illegal_levels():
    with pytest.raises(ValueError):
        GroupTree(31, 5, 1)
    with pytest.raises(ValueError):
        GroupTree(8, 1, 4)


def test_adopted_index():
    tree = group_tree(242, 5, 0)
    assert tree.band_size == [8, 8, 15, 30, 60, 121]
    h1, h2 = tree.band_offset[5], tree.band_offset[4]
    assert tree.parent[(h1 + 120) << 6] == (h2 + 59) << 6
    tree = group_tree(200, 5, 0)
    assert tree.band_size == [7, 6, 12, 25, 50, 100]
    assert tree.parent[(tree.band_offset[3] + 24) << 6] == (tree.band_offset[2] + 11) << 6
    # band 0 index 6 has no spectral child
    assert not tree.has_children[6 << 6]


def test_class_numbers():
    tree = group_tree(16, 2, 3)
    # LL of band 0, HL3 of band 1, HH1 of band 2
    assert tree.klass[0] == 0
    assert tree.klass[(tree.band_offset[1] << 6) + 1] == 1 * 3 + 1
    assert tree.klass[(tree.band_offset[2] << 6) + 63] == 3 * 3 + 2
    assert tree.class_count[0] == tree.band_size[0]
    assert tree.class_width[0] == 8 + int(np.ceil(np.log2(tree.band_size[0])))


def brute_max_maps(tree, magnitude):
    children = tree.children_by_rule()

    def descendants(node):
        out = []
        for kid in children[node]:
            out.append(kid)
            out += descendants(kid)
        return out
    dmax = np.zeros(tree.size, dtype=np.int64)
    gmax = np.zeros(tree.size, dtype=np.int64)
    for node in range(tree.size):
        d = descendants(node)
        kids = set(children[node])
        dmax[node] = max((magnitude[n] for n in d), default=0)
        gmax[node] = max((magnitude[n] for n in d if n not in kids), default=0)
    return dmax, gmax


@pytest.mark.parametrize('bands,ls,lxy', [(5, 2, 3), (3, 1, 2), (1, 0, 3), (12, 3, 0)])
def test_max_maps(bands, ls, lxy):
    tree = group_tree(bands, ls, lxy)
    magnitude = np.random.default_rng(bands).integers(0, 1000, tree.size)
    magnitude[magnitude < 700] = 0
    dmax, gmax = tree.max_maps(magnitude)
    brute_d, brute_g = brute_max_maps(tree, magnitude)
    assert np.array_equal(dmax, brute_d)
    assert np.array_equal(gmax, brute_g)
