import numpy as np

LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])


def expected_values(h0, h1, levels=LEVELS):
    """Noise-free samples of the two-tap target, indexed [current][previous]."""
    levels = np.asarray(levels, dtype=float)
    return h0 * levels[:, None] + h1 * levels[None, :]


def two_tap_samples(symbols, h0, h1, levels=LEVELS, previous=None):
    """Noise-free two-tap channel output for level indices along the last axis."""
    symbols = np.asarray(symbols)
    levels = np.asarray(levels, dtype=float)
    value = levels[symbols]
    before = np.empty_like(value)
    before[..., 1:] = value[..., :-1]
    before[..., 0] = 0.0 if previous is None else levels[previous]
    return h0 * value + h1 * before


def viterbi(samples, expect):
    """Maximum-likelihood sequence detection for a four-state two-tap trellis.

    The state is the previous symbol, every start state is equally likely and
    the whole record is traced back from the best final state, so the path
    memory is the record length. Leading axes of samples are independent
    records. Returns level indices with the shape of samples.

    The record is cut into segments that are searched side by side from each
    of the four start states (min-plus products), then joined by a short pass
    over the segment boundaries. The result is the plain Viterbi traceback.
    """
    samples = np.asarray(samples, dtype=float)
    shape = samples.shape
    records = samples.reshape(-1, shape[-1])
    batch, length = records.shape
    expect = np.asarray(expect, dtype=float)

    # segments, padded with steps that carry no metric
    span = max(16, int(np.ceil(np.sqrt(length))))
    segments = -(-length // span)
    padded = np.zeros((batch, segments * span))
    padded[:, :length] = records
    live = np.zeros(segments * span, dtype=bool)
    live[:length] = True
    padded = padded.reshape(batch * segments, span)
    live = live.reshape(segments, span)
    live = np.broadcast_to(live[None], (batch, segments, span)).reshape(batch * segments, span)
    count = batch * segments

    # per-segment transfer from every start state, indexed [start][state][segment]
    transfer = np.broadcast_to(np.where(np.eye(4, dtype=bool), 0.0, np.inf)[:, :, None], (4, 4, count))
    decision = np.zeros((span, 4, 4, count), dtype=np.int8)
    padded = padded.T
    live = live.T
    for step in range(span):
        branch = (padded[step] - expect[:, :, None]) ** 2
        branch *= live[step]
        # the previous state is chosen by a strict comparison in index
        # order, so a tie keeps the lowest index as argmin would
        best_metric = transfer[:, None, 0] + branch[None, :, 0]
        best = decision[step]
        for previous in range(1, 4):
            metric = transfer[:, None, previous] + branch[None, :, previous]
            better = metric < best_metric
            np.minimum(metric, best_metric, out=best_metric)
            np.copyto(best, previous, where=better)
        transfer = best_metric

    # join the segments
    transfer = transfer.transpose(2, 0, 1).reshape(batch, segments, 4, 4)
    origin = np.empty((batch, segments, 4), dtype=np.int8)
    metric = np.zeros((batch, 4))
    for segment in range(segments):
        total = metric[:, :, None] + transfer[:, segment]
        best = total.argmin(axis=1)
        metric = np.take_along_axis(total, best[:, None, :], axis=1)[:, 0]
        metric -= metric.min(axis=1, keepdims=True)
        origin[:, segment] = best

    # start and end state of every segment
    rows = np.arange(batch)
    end = np.empty((batch, segments), dtype=np.int64)
    first = np.empty((batch, segments), dtype=np.int64)
    state = metric.argmin(axis=1)
    for segment in range(segments - 1, -1, -1):
        end[:, segment] = state
        state = origin[rows, segment, state]
        first[:, segment] = state
    end = end.reshape(count)
    first = first.reshape(count)

    # traceback inside the segments
    out = np.empty((count, span), dtype=np.int8)
    index = np.arange(count)
    state = end
    for step in range(span - 1, -1, -1):
        out[:, step] = state
        state = decision[step, first, state, index]
    return out.reshape(batch, segments * span)[:, :length].reshape(shape)


def dfe_slicer(samples, h0, h1, levels=LEVELS):
    """Symbol-by-symbol slicer with one tap of decision feedback."""
    samples = np.asarray(samples, dtype=float)
    shape = samples.shape
    records = samples.reshape(-1, shape[-1])
    levels = np.asarray(levels, dtype=float)
    thresholds = h0 * (levels[1:] + levels[:-1]) / 2.0
    out = np.empty(records.shape, dtype=np.int8)
    previous = np.zeros(records.shape[0])
    for step in range(records.shape[1]):
        cleaned = records[:, step] - h1 * previous
        decided = np.searchsorted(thresholds, cleaned)
        out[:, step] = decided
        previous = levels[decided]
    return out.reshape(shape)


def symbol_errors(decided, sent):
    return np.count_nonzero(np.asarray(decided) != np.asarray(sent), axis=-1)


def symbol_error_rate(decided, sent):
    return symbol_errors(decided, sent) / np.asarray(sent).shape[-1]


def quantize(samples, low=-128, high=127):
    """Round to the nearest integer, halves away from zero, and saturate."""
    samples = np.asarray(samples, dtype=float)
    rounded = np.sign(samples) * np.floor(np.abs(samples) + 0.5)
    return np.clip(rounded, low, high).astype(np.int64)


def snr_db(h0, sigma, levels=LEVELS):
    """Main-cursor signal power over noise power, in dB."""
    power = np.mean((h0 * np.asarray(levels, dtype=float)) ** 2)
    return 10.0 * np.log10(power / np.asarray(sigma, dtype=float) ** 2)


def sigma_for_snr(h0, snr, levels=LEVELS):
    power = np.mean((h0 * np.asarray(levels, dtype=float)) ** 2)
    return np.sqrt(power / 10.0 ** (np.asarray(snr, dtype=float) / 10.0))


def ser_curve(h0, h1, snrs, length, seed, levels=LEVELS, quantized=False):
    """Floating-point detector error rate at each SNR in dB.

    Every SNR sees the same symbols and the same unit noise record scaled to
    its own level, so the curve is smooth enough to interpolate.
    """
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, length)
    unit = rng.standard_normal(length)
    clean = two_tap_samples(symbols, h0, h1, levels, previous=rng.integers(0, 4))
    sigmas = sigma_for_snr(h0, snrs, levels)
    noisy = clean[None, :] + sigmas[:, None] * unit[None, :]
    if quantized:
        noisy = quantize(noisy)
    decided = viterbi(noisy, expected_values(h0, h1, levels))
    return symbol_error_rate(decided, symbols[None, :])


def snr_for_ser(h0, h1, target, length, seed, levels=LEVELS, quantized=False,
                low=8.0, high=30.0, points=12, rounds=3):
    """SNR in dB at which the floating-point detector reaches the target SER."""
    def rates(snrs):
        return ser_curve(h0, h1, snrs, length, seed, levels, quantized)
    return snr_for_rate(rates, target, low, high, points, rounds)


def snr_for_rate(rates_at, target, low=8.0, high=30.0, points=12, rounds=3):
    """SNR in dB at which rates_at, a falling error rate curve, reaches target.

    rates_at(snrs) returns the rate at each SNR of an array. A grid over the
    bracket is evaluated, the bracket is narrowed to the two points around the
    target and log rate is interpolated linearly in dB.
    """
    for _ in range(rounds):
        snrs = np.linspace(low, high, points)
        rates = np.asarray(rates_at(snrs), dtype=float)
        above = np.nonzero(rates >= target)[0]
        below = np.nonzero(rates < target)[0]
        if above.size == 0 or below.size == 0:
            raise ValueError("target error rate is outside the SNR bracket")
        left = above.max()
        right = below[below > left].min() if np.any(below > left) else left + 1
        low, high = snrs[left], snrs[min(right, points - 1)]
    rate_low, rate_high = rates[left], rates[min(right, points - 1)]
    if rate_high <= 0.0 or rate_high == rate_low:
        return high
    slope = (np.log10(rate_high) - np.log10(rate_low)) / (high - low)
    return low + (np.log10(target) - np.log10(rate_low)) / slope


def clopper_pearson(errors, count, level=0.95):
    """Exact binomial interval of an error rate from errors out of count."""
    from scipy.stats import beta

    tail = (1.0 - level) / 2.0
    low = 0.0 if errors == 0 else float(beta.ppf(tail, errors, count - errors + 1))
    high = 1.0 if errors == count else float(beta.ppf(1.0 - tail, errors + 1, count - errors))
    return low, high


def error_events(decided, sent):
    """Runs of consecutive wrong symbols along the last axis."""
    wrong = np.asarray(decided) != np.asarray(sent)
    starts = wrong.copy()
    starts[..., 1:] &= ~wrong[..., :-1]
    return np.count_nonzero(starts, axis=-1)


def ratio_interval(errors_test, errors_reference, z=1.96):
    """Ratio of two error counts over paired batches, with a normal interval.

    The batches carry the same noise for both detectors, so the ratio's
    standard error comes from the spread of the paired batch counts.
    """
    test = np.asarray(errors_test, dtype=float)
    reference = np.asarray(errors_reference, dtype=float)
    batches = test.size
    ratio = test.sum() / reference.sum()
    residual = test - ratio * reference
    error = np.sqrt(np.sum(residual ** 2) / (batches * (batches - 1))) / reference.mean()
    return ratio, ratio - z * error, ratio + z * error
