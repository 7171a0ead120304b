import pytest

from ith_model import layout as L
from ith_model import packet as pk


@pytest.mark.parametrize('bands, row', [(1, 1), (2, 2), (3, 4), (4, 4), (5, 8), (7, 8), (8, 8),
                                        (12, 8), (242, 8)])
def test_row_bands(bands, row):
    assert L.row_bands(bands) == row


def test_work_needed_w16_nb2():
    # segment buffer 64 * 2 * 32 * 2 = 8 KiB, coefficient 16 * 256 * 2 = 8 KiB,
    # coded 16 * (512 + 64 * 8 + 1024) = 32 KiB, RD table 16 * 1792 = 28 KiB
    config = pk.Config(width=16, bands=2, ls=1, lxy=3)
    assert L.slot_sizes(config) == {'segment': 8192, 'coefficient': 8192, 'coded': 32768,
                                    'rd_table': 28672}
    assert L.work_needed(config) == 2 * (8192 + 8192 + 32768 + 28672)
    slots = L.slots(config)
    assert slots['coefficient'] == (16384, 24576, 8192)
    assert slots['rd_table'][0] == 16384 + 16384 + 65536


def test_segment_slot_grows_to_eight_bands():
    # from NB 5 up a row keeps 8 bands, as every row did before
    for bands in (5, 8, 9, 16):
        config = pk.Config(width=24, bands=bands, ls=0, lxy=3)
        assert L.slot_sizes(config)['segment'] == 64 * -(-bands // 8) * 3 * 256
    assert L.slot_sizes(pk.Config(width=24, bands=3, ls=0, lxy=3))['segment'] == 64 * 3 * 128


def test_staging_follows_the_other_stores():
    config = pk.Config(width=24, bands=8, ls=3, lxy=3)
    slots = L.slots(config, 'bil')
    assert L.stage_lines(24, 8) == 4
    assert slots['staging'][2] == 4 * 2 * 1 * 256
    assert slots['staging'][0] == L.work_needed(config)
    assert L.work_needed(config, 'bil') == L.work_needed(config) + 2 * 4096
