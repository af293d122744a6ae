import numpy as np
import pytest

from dv.model import frontend as fe
from dv.model.rxdsp import ResetSync


def test_trim_rounding_examples():
    # p = -512 gives 0 and p = -1536 gives -1, halves round up
    assert fe.trim_samples([-1], 0, 64)[0] == 0
    assert fe.trim_samples([-3], 0, 64)[0] == -1
    assert fe.trim_samples([0], 1, 512)[0] == 1
    adc = np.arange(-64, 64)
    assert np.array_equal(fe.trim_samples(adc, 0, 256), 2 * adc)
    assert fe.trim_samples([63], 127, 511)[0] == 127
    assert fe.trim_samples([-64], -128, 511)[0] == -128


def cap_run(build, words, cfg, rst):
    cap = fe.CapModel(build)
    return [cap.step(w, cfg, r) for w, r in zip(words, rst)]


def test_cap_timing_after_reset():
    n = 160
    rng = np.random.default_rng(1)
    words = [rng.integers(-64, 64, n) for _ in range(12)]
    cfg = fe.CapConfig()
    cfg.offset[:] = 4
    rst = [False] * 3 + [True] * 9
    out = cap_run("large", words, cfg, rst)
    r = 3
    for cycle in range(r + 1):
        assert not out[cycle][0].any()
    assert np.array_equal(out[r + 1][0], fe.trim_samples(np.zeros(n), 4, 256))
    for cycle in range(r + 2, 12):
        assert np.array_equal(out[cycle][0], fe.trim_samples(words[cycle - 2], 4, 256))


def test_cap_statistics_window():
    n, s, w = 80, 16, 2
    rng = np.random.default_rng(2)
    words = [rng.integers(-64, 64, n) for _ in range(30)]
    cfg = fe.CapConfig(window_log2=w, select=5)
    rst = [False] * 2 + [True] * 28
    out = cap_run("small", words, cfg, rst)
    r = 2
    first = r + 3 + 2 ** w
    assert all(o[1] == (0, 0) for o in out[:first])
    # the window holds the ADC words of cycles r .. r + 2^w - 1
    samples = 2 * np.concatenate([words[c][5::s] for c in range(r, r + 2 ** w)])
    assert out[first][1] == (int(samples.sum()), int(np.abs(samples).sum()))
    second = 2 * np.concatenate([words[c][5::s] for c in range(r + 2 ** w, r + 2 ** (w + 1))])
    assert out[first + 2 ** w][1] == (int(second.sum()), int(np.abs(second).sum()))
    assert out[first + 2 ** w - 1][1] == out[first][1]
    cfg_high = fe.CapConfig(window_log2=w, select=16)
    assert fe.CapModel("small").step(words[0], cfg_high)[1] == (0, 0)


def test_target_table():
    cfg = fe.DetConfig(h0=64, h1=32, levels=(-60, -20, 20, 60))
    table = fe.target_table(cfg)
    assert table[3][0] == 60 - 30
    assert table[0][3] == -60 + 30
    assert table[2][1] == 20 - 10
    cfg = fe.DetConfig(h0=127, h1=127, levels=(-128, -128, 127, 127))
    assert fe.target_table(cfg)[0][0] == -508
    cfg = fe.DetConfig(h0=-128, h1=-128, levels=(-128, -128, 127, 127))
    assert fe.target_table(cfg)[0][0] == 511


def reference_equalizer(stream, coef, n_symbols):
    """Direct form over the whole stream: y[n] = sum c[t] x[n + 4 - t]."""
    taps = len(coef)
    out = np.zeros(n_symbols, dtype=np.int64)
    for n in range(n_symbols):
        acc = 0
        for t in range(taps):
            k = n + 4 - t
            if 0 <= k < len(stream):
                acc += coef[t] * stream[k]
        out[n] = min(max((acc + 32) >> 6, -128), 127)
    return out


@pytest.mark.parametrize("build", ["large", "small"])
def test_equalizer_against_direct_form(build):
    n = fe.BUILDS[build]["syms"]
    taps = fe.BUILDS[build]["taps"]
    rng = np.random.default_rng(3)
    coef = rng.integers(-128, 128, taps)
    ffe = fe.FfeModel(build)
    ffe.banks[0] = coef
    table = np.zeros((4, 4), dtype=np.int64)
    words = [rng.integers(-128, 128, n) for _ in range(6)]
    eq = [ffe.step(w, fe.FfeCtl(), table)[0] for w in words + [np.zeros(n)] * 2]
    stream = np.concatenate(words)
    expect = reference_equalizer(stream, coef, len(stream))
    # eq word of sample word k (presented two cycles later) holds y[kN + i - 4]
    got = np.concatenate(eq[2:2 + len(words)])
    assert np.array_equal(got[4:], expect[:len(stream) - 4])


def test_swap_timing():
    build = "small"
    n = 80
    ffe = fe.FfeModel(build)
    table = np.zeros((4, 4), dtype=np.int64)
    ffe.step(np.zeros(n), fe.FfeCtl(wr_valid=True, wr_tap=4, wr_data=32), table)
    word = np.full(n, 10)
    outs = []
    for cycle in range(8):
        ctl = fe.FfeCtl(swap=(cycle == 3))
        outs.append(ffe.step(word, ctl, table)[0])
    # swap seen in cycle t = 3: eq of cycle t + 2 uses the old bank, t + 3 the new one
    assert (outs[5] == 10).all()
    assert (outs[6] == 5).all()


def slice_prefix(eq, table, carry):
    """Independent slicer: composes the per-position maps, then applies the carry."""
    n = len(eq)
    maps = []
    for i in range(n):
        row = []
        for p in range(4):
            distance = [abs(int(eq[i]) - int(table[c][p])) for c in range(4)]
            row.append(distance.index(min(distance)))
        maps.append(row)
    prefix = [list(range(4))]
    for i in range(n):
        prefix.append([maps[i][prefix[-1][q]] for q in range(4)])
    dec = [prefix[i + 1][carry] for i in range(n)]
    previous = [carry] + dec[:-1]
    err = [int(eq[i] >= table[dec[i]][previous[i]]) for i in range(n)]
    return np.array(dec), np.array(err)


def test_slicer_matches_prefix_form():
    rng = np.random.default_rng(4)
    table = fe.target_table(fe.DetConfig(h0=64, h1=40, levels=(-60, -20, 20, 60)))
    for trial in range(20):
        eq = rng.integers(-128, 128, 160)
        eq[::7] = table[rng.integers(0, 4), rng.integers(0, 4)]
        carry = int(rng.integers(0, 4))
        dec, err = fe.slice_word(eq, table, carry)
        ref_dec, ref_err = slice_prefix(eq, table, carry)
        assert np.array_equal(dec, ref_dec)
        assert np.array_equal(err, ref_err)


def test_slicer_tie_takes_lowest_level():
    table = np.zeros((4, 4), dtype=np.int64)
    table[:, 0] = [-10, 10, 30, 50]
    dec, err = fe.slice_word(np.array([0]), table, 0)
    assert dec[0] == 0 and err[0] == 1


def test_reset_sync_releases_at_second_edge():
    sync = ResetSync()
    seen = [sync.step(v) for v in [0, 0, 1, 1, 1, 0, 1, 1, 1]]
    assert seen == [False, False, False, False, True, False, False, False, True]


def test_register_model_fields():
    regs = fe.RegModel("small")
    assert regs.kind(fe.ADDR_TRIM + 4 * 16) is None
    assert regs.kind(fe.ADDR_FFE_SHADOW + 4 * 12) is None
    assert regs.kind(fe.ADDR_FFE_ACTIVE + 4 * 11) == "ro"
    assert regs.write_error(fe.ADDR_ID)
    assert not regs.write_error(fe.ADDR_CMD)
    regs.step((fe.ADDR_DET_LEVELS, 0x11223344, 0b0101))
    assert regs.values[fe.ADDR_DET_LEVELS] == 0x3C22EC44
    regs.step((fe.ADDR_CMD, fe.CMD_FFE_SWAP, 0xF))
    assert regs.ffe_ctl().swap
    regs.step(None)
    assert not regs.ffe_ctl().swap
