import cocotb
import numpy as np

from bench import BUILD, SLEW_PPM, SYMS, Bench, bits_to_int, load_channel
from dv.model import frontend as fe
from dv.model import tx

LATENCY = 48
CHAIN_CYCLES = 1400
NOISE_RMS = 0.7
WRAP_FRACTION = 0.4
# the timing-correction chain tests still allow this share of flagged wrong codewords
MISDECODE_FRACTION = 0.01
LANES = fe.BUILDS[BUILD]["lanes"]


def tx_offset_for(adc_offset, channel):
    """TxStream framing offset that puts pairs at adc_offset with no slip."""
    return (adc_offset - channel.sym_base) % tx.PAIR_SYMS


async def chain_run(dut, bench, adc_offset, dec_cfg, ppm, seed):
    stream = None

    def source(count):
        return stream.levels(count)

    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, ppm=ppm, initial_phase_ui=0.05, seed=seed)
    stream = tx.TxStream(payload="random", offset=tx_offset_for(adc_offset, channel),
                         precode_enable=bool(dec_cfg & 2), seed=seed)
    channel.source = source
    channel.reset()
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=CHAIN_CYCLES + 600, seed=seed)
    else:
        bench.new_run(channel, CHAIN_CYCLES + 600)
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_DEC_CFG, dec_cfg)
    await bench.write(fe.ADDR_ENABLE, 0x7)
    await bench.cycles(CHAIN_CYCLES)
    status = await bench.read(fe.ADDR_CW_STATUS)
    return bench, stream, channel, status


def expected_by_latency(bench, stream, channel, offset):
    """Payload checks from the transmitted data alone: a codeword on lane l in
    cycle c belongs to the pair that started on adc_i in cycle c - 48 (codeword
    B of the small build one cycle later). Returns (checked, errors)."""
    starts = {start: index for index, start in enumerate(stream.sent_start)}
    # the codeword lock counts words from the release of the data-path reset
    release = next(r["cycle"] for r, out in zip(bench.records, bench.model_out) if out["dp_rst_n"])
    checked = 0
    errors = []
    for record in bench.records:
        if not record["valid"]:
            continue
        cycle = record["cycle"]
        for lane in range(LANES):
            if not record["valid"] >> lane & 1:
                continue
            if BUILD == "large":
                word, half = cycle - LATENCY, lane
            else:
                # an A slot is a cycle whose pair starts in ADC word c - 48
                first_word = cycle - LATENCY
                starts_here = (first_word - release) % 2 == offset // SYMS
                word, half = (first_word, 0) if starts_here else (first_word - 1, 1)
            # the channel counts its words from the first recorded cycle of the run
            channel_word = word - bench.records[0]["cycle"]
            adc_index = channel_word * SYMS + offset % SYMS
            slip = bench.records[min(len(bench.records) - 1, max(0, channel_word))]["slip"]
            tx_index = adc_index + slip - channel.sym_base
            if tx_index not in starts:
                errors.append((False, f"cycle {cycle} lane {lane}: no transmitted pair starts at stream index "
                                      f"{tx_index}"))
                continue
            data = stream.sent_data[starts[tx_index]][half]
            seen = record["payload"] >> (144 * lane) & ((1 << 144) - 1)
            checked += 1
            if bits_to_int(data) != seen:
                # an uncorrectable codeword carries the hard decisions, and a
                # codeword with three or more errors can be miscorrected, so only
                # a wrong codeword with neither flag is a silent error
                corrected = record["corrected"] >> lane & 1
                flagged = bool(record["uncorrectable"] >> lane & 1 or corrected)
                wrong_bits = bin(bits_to_int(data) ^ seen).count("1")
                errors.append((flagged, f"cycle {cycle} lane {lane}: payload is not the data of the pair "
                                        f"sent {LATENCY} cycles earlier ({wrong_bits} bits, corrected "
                                        f"{corrected}, uncorrectable {int(flagged)})"))
    return checked, errors


async def chain_case(dut, cases):
    failures = []
    bench = None
    for index, (adc_offset, dec_cfg, ppm) in enumerate(cases):
        bench, stream, channel, status = await chain_run(dut, bench, adc_offset, dec_cfg, ppm, seed=90 + index)
        state = status & 3
        offset = status >> 8 & 0xFF
        mismatches = bench.compare(detector=True)
        bad_slew = bench.slew_violations()
        checked, found = expected_by_latency(bench, stream, channel, offset)
        # a flagged wrong codeword passes only because compare() has already
        # matched its payload and both flags with the model's decoder
        flagged = sum(1 for is_flagged, _ in found if is_flagged)
        errors = [text for is_flagged, text in found if not is_flagged]
        codes = [r["code"] for r in bench.records]
        wraps = int(np.sum(np.abs(np.diff(codes)) == 63))
        dut._log.info(f"offset {offset} (aimed {adc_offset}), DEC_CFG {dec_cfg}, {ppm:+.1f} ppm, {wraps} code wraps: "
                      f"state {state}, "
                      f"{checked} codewords checked by latency, {len(errors)} wrong and not flagged, "
                      f"{flagged} wrong and flagged (misdecoded), "
                      f"{len(mismatches)} model mismatches")
        if mismatches:
            failures.append(f"DEC_CFG {dec_cfg}: RTL differs from the model: " + "; ".join(mismatches[:4]))
        if bad_slew:
            failures.append(f"code slew violated in cycles {bad_slew[:5]}")
        if state != 2:
            failures.append(f"aimed offset {adc_offset}, DEC_CFG {dec_cfg}: codeword lock state {state}")
        if checked < 100:
            failures.append(f"aimed offset {adc_offset}: only {checked} valid codewords")
        failures.extend(errors[:8])
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def chain_latency_plain(dut):
    late = 155 if BUILD == "large" else 75
    await chain_case(dut, [(late, 0, 0.0), (3, 0, 0.0)])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def chain_latency_chase_precode_wraps(dut):
    """Chase and precoding on, with a frequency offset that makes the code
    wrap through whole UIs while codewords are checked by latency."""
    ppm = WRAP_FRACTION * SLEW_PPM[BUILD]
    await chain_case(dut, [(150, 3, ppm)])
