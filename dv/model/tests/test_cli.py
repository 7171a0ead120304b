import numpy as np
import pytest

from ith_model import cli, packet as pk


def test_encode_decode(tmp_path, capsys):
    cube_path = str(tmp_path / 'cube.npy')
    packets = str(tmp_path / 'packets.hex')
    cli.main(['generate', '--seed', '2', '--lines', '70', '--width', '16', '--bands', '6',
              '--out', cube_path])
    cli.main(['encode', '--cube', cube_path, '--out', packets, '--lossless', '--lxy', '2'])
    decoded = str(tmp_path / 'decoded.npy')
    cli.main(['decode', '--packets', packets, '--cube', cube_path, '--out', decoded])
    assert np.array_equal(np.load(decoded), np.load(cube_path))
    text = capsys.readouterr().out
    assert 'MAD       0' in text
    assert len(cli.read_packet_hex(packets)) == 2


def test_testbench_files(tmp_path):
    out = tmp_path / 'tb'
    cli.main(['testbench', '--out', str(out), '--ports', '2', '--lines', '66', '--width', '16',
              '--bands', '4', '--filter', '97', '--bpppb', '2', '--progression', 'quality',
              '--layers', '2'])
    beats = (out / 'sensor_1.hex').read_text().split('\n')
    assert beats[0].startswith('3 ') and len(beats[0]) == 10
    assert len([b for b in beats if b]) == 66 * 16 * 4 // 2
    starts = [i for i, b in enumerate(beats) if b.startswith('3 ')]
    assert starts == [0, 64 * 32]
    data = np.load(out / 'cube_1.npy')
    first = int(beats[0].split()[1], 16)
    assert first & 0xFFFF == data[0, 0, 0] and first >> 16 == data[0, 0, 1]
    packets = cli.read_packet_hex(str(out / 'packets_0.hex'))
    headers = [pk.unpack_header(p) for p in packets]
    assert [h.lines for h in headers] == [64, 2]
    assert headers[0].flags == 0
    assert headers[1].flags == pk.FLAG_PARTIAL | pk.FLAG_DROPOUT
    assert not list(out.glob('*.json'))
    regs = (out / 'regs_1.txt').read_text().split('\n')
    assert regs[0].split()[0] == '0208'


def test_bounds_match_the_specification(capsys):
    cli.main(['bounds'])
    text = capsys.readouterr().out
    assert '2.82 (H5)' in text and '2.75 (H3)' in text and '21.3' in text
    assert '3.70 (L3)' in text and 'below 2^22' in text and 'below 2^20' in text


def test_error_command(capsys):
    cli.main(['error'])
    rows = capsys.readouterr().out.strip().split('\n')[1:]
    assert len(rows) == 3
    for row in rows:
        rounding_max = float(row.split()[3])
        assert rounding_max < 1.0


def test_accuracy_command(capsys):
    cli.main(['accuracy', '--seeds', '7'])
    rows = capsys.readouterr().out.strip().split('\n')
    assert rows[0].startswith('seed') and len(rows) == 2
    fixed, model = cli.analysis.accuracy(7)
    assert float(rows[1].split()[3]) == pytest.approx(fixed['RRMSE'] / model['RRMSE'], abs=1e-4)


@pytest.mark.parametrize('lines', [64, 3])
def test_incomplete_last_line(lines):
    data = np.full((lines, 8, 4), 1000, dtype=np.uint16)
    config = pk.Config(width=8, bands=4, ls=2, lxy=0, lossless=True)
    beats = cli.sensor_beats(data, tail=5)
    assert len(beats) == lines * 16 + 5
    assert beats[lines * 16] == ((3 if lines == 64 else 1), cli.TAIL_WORD)
    results = cli.encode_cube(data, config, partial_flags=pk.FLAG_DROPOUT, tail=5)
    # after a whole segment the tail opens one that closes with no line
    assert [r.header.lines for r in results] == ([64, 0] if lines == 64 else [3])
    last = results[-1].packet
    assert last[2] == pk.FLAG_PARTIAL | pk.FLAG_DROPOUT
    if lines == 64:
        assert len(last) == pk.HEADER_BYTES and last[3] == 0
    with pytest.raises(ValueError):
        cli.sensor_beats(data, tail=16)


def test_stream_with_dropped_segments():
    config = pk.Config(width=16, bands=4, ls=2, lxy=2, lossless=True)
    data = np.arange(200 * 16 * 4, dtype=np.uint16).reshape(200, 16, 4) % 4099
    whole = [r.packet for r in cli.encode_cube(data, config)]
    stream = cli.encode_stream(data, config, dropped=(1, 2))
    assert stream.numbers == [0, 3]
    assert stream.packets == [whole[0], whole[3]]
    assert [pk.unpack_header(p).segment for p in stream.packets] == [0, 3]
    assert stream.overruns == [(1, cli.OVERRUN_DROPPED_WHOLE), (2, cli.OVERRUN_DROPPED_WHOLE)]
    assert stream.overrun_beats == 2 * 64 * 16 * 4 // 2
    assert stream.segments == 4
    assert cli.segment_beats(data) == [2048, 2048, 2048, 8 * 32]
    assert cli.segment_beats(data[:128], tail=5) == [2048, 2048, 5]
    with pytest.raises(ValueError):
        cli.encode_stream(data, config, dropped=(4,))
