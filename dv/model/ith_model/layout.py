"""Work region of a context: store slots, their offsets and WORK_NEEDED."""

from .group import coded_stride

PAGE = 4096

# stores in the order they are placed, with the memory IDs that reach them
STORES = ('segment', 'coefficient', 'coded', 'rd_table', 'staging')
STORE_IDS = {'segment': (0, 1), 'coefficient': (2, 3), 'coded': (4, 6), 'rd_table': (5,),
             'staging': (8,)}


def page(size):
    return -(-size // PAGE) * PAGE


def row_bands(bands):
    """PB, the bands a segment buffer row keeps: NB up to a power of two, at most 8."""
    return 8 if bands >= 8 else 1 << (bands - 1).bit_length()


def stage_lines(width, bands):
    """NL, the lines of a BIL staging slot: 512 / P between 1 and 16, where P is
    W times NB with both rounded down to powers of two."""
    p = (1 << (width.bit_length() - 1)) * (1 << (bands.bit_length() - 1))
    return min(16, max(1, 512 // p))


def slot_sizes(config, order='bip'):
    """Bytes of one slot of each store, before rounding to 4 KiB."""
    w8 = config.width // 8
    nbb = -(-config.bands // 8)
    groups = 8 * w8
    classes = (config.ls + 1) * (config.lxy + 1)
    chunks = 26 * classes
    sizes = {'segment': 64 * nbb * w8 * 32 * row_bands(config.bands),
             'coefficient': groups * 256 * config.bands,
             'coded': groups * coded_stride(config.bands, classes),
             'rd_table': groups * (-(-8 * (chunks + 1) // 256) * 256)}
    if order == 'bil':
        sizes['staging'] = stage_lines(config.width, config.bands) * \
            -(-config.width // 16) * nbb * 256
    return sizes


def slots(config, order='bip'):
    """(offset of slot 0, offset of slot 1, size) of each store in the work region."""
    placed = {}
    offset = 0
    for store, size in slot_sizes(config, order).items():
        placed[store] = (offset, offset + page(size), size)
        offset += 2 * page(size)
    return placed


def work_needed(config, order='bip'):
    """WORK_NEEDED: both slots of every store, each slot on 4 KiB."""
    return sum(2 * page(size) for size in slot_sizes(config, order).values())


def segment_row(width, bands, block, column, line):
    """Offset of one line of a group column and band block in a segment buffer slot."""
    return ((block * (width // 8) + column) * 64 + line) * 32 * row_bands(bands)
