import numpy as np

from dv.model import frontend as fe
from dv.model import gen_channels, tx
from dv.model.channel import Channel, ChannelConfig
from dv.model.rxdsp import LATENCY, RxdspModel, code_steps


def load_settings(model, setting, dec_cfg):
    for tap, coef in enumerate(setting["ffe"]):
        model.regs.step((fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF, 0xF))
        yield
    model.regs.step((fe.ADDR_CMD, fe.CMD_FFE_SWAP, 0xF))
    yield
    model.regs.step((fe.ADDR_DET_TARGET, (setting["det_h1"] & 0xFF) << 8 | setting["det_h0"] & 0xFF, 0xF))
    yield
    levels = sum((level & 0xFF) << (8 * i) for i, level in enumerate(setting["det_levels"]))
    model.regs.step((fe.ADDR_DET_LEVELS, levels, 0xF))
    yield
    model.regs.step((fe.ADDR_DEC_CFG, dec_cfg, 0xF))
    yield
    model.regs.step((fe.ADDR_ENABLE, 7, 0xF))
    yield


def closed_loop(build, ratio, aim, dec_cfg, cycles, ppm=0.0):
    """Whole-lane model in a closed loop with the channel; register writes are
    applied one per cycle through the register model's write path."""
    sizes = fe.BUILDS[build]
    case = gen_channels.load_case(ratio)
    channel = Channel(ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                                    noise_rms=0.5, ppm=ppm, initial_phase_ui=0.1, seed=5),
                      sizes["syms"], sizes["sub_adcs"])
    stream = tx.TxStream(offset=(aim - channel.sym_base) % tx.PAIR_SYMS,
                         precode_enable=bool(dec_cfg & 2), seed=5)
    channel.source = stream.levels
    channel.reset()
    model = RxdspModel(build, detector=True)
    writes = None
    code = 0
    out = []
    for cycle in range(cycles):
        rst_n = cycle >= 3
        word = channel.word(code)
        step = model.step(rst_n, word)
        if cycle == 8:
            writes = load_settings(model, case["builds"][build], dec_cfg)
        if writes is not None and cycle > 8:
            # a write lands at the edge that ends this cycle
            next(writes, None)
        code = step["code"]
        out.append((cycle, channel.slip(), step))
    return model, stream, channel, out


def test_whole_lane_locks_and_keeps_latency():
    build = "small"
    model, stream, channel, out = closed_loop(build, 0.5, 75, 3, 1100)
    assert model.cw_status["state"] == 2
    # the lock counts words from the release of the data-path reset, so the
    # reported offset of the small build depends on the parity of that cycle
    release = next(cycle for cycle, _, step in out if step["dp_rst_n"])
    offset = model.cw_status["offset"]
    assert offset == (75 - 80 * release) % 160
    starts = {start: index for index, start in enumerate(stream.sent_start)}
    checked = 0
    codes = []
    for cycle, slip, step in out:
        codes.append(step["code"])
        payload = step["payload"]
        if not payload["valid"][0]:
            continue
        word = cycle - LATENCY
        if (word - release) % 2 != offset // 80:
            word, half = word - 1, 1
        else:
            half = 0
        start = word * 80 + offset % 80 + slip - channel.sym_base
        index = starts[start]
        assert np.array_equal(payload["payload"][0], stream.sent_data[index][half]), f"cycle {cycle}"
        assert not payload["uncorrectable"][0]
        checked += 1
    assert checked > 300
    assert np.all(np.abs(code_steps(codes[3:])) <= 1)
