"""Two-dimensional read channel stimulus"""

from dataclasses import dataclass, field

import numpy as np

from .eq2d import CENTRE, EQ_TAPS

LANES = 4
ADC_W = 6
ADC_MIN = -(1 << (ADC_W - 1))
ADC_MAX = (1 << (ADC_W - 1)) - 1
SYNC_W = 16
DEFAULT_SYNC = 0x069D


@dataclass
class Channel:
    readers: int = 3
    tracks: int = 3

    # Timing, in bits and bits per sample
    rate: float = 0.9375
    offset: float = 0.0
    phase: float = 0.0
    skew: list | None = None
    jitter: float = 0.0

    # Pulse and head geometry, in bits and track pitches. The response is "erf", a transition response of
    # width pw50, or "pr121", a band-limited symbol response whose samples at the bit centres are exactly
    # (1, 2, 1) / 4.
    response: str = "erf"
    pw50: float = 2.0
    reader_pos: list | None = None
    reader_width: float | None = None
    interferers: bool = True

    # Levels, in ADC steps
    amplitude: float = 22.0
    snr_db: float | None = 30.0
    asym: float = 0.0
    baseline: float = 0.0

    # Wander is a list of (amplitude, period in bits), each at a drawn phase, or with a sector and a
    # data bit added, at which it crosses zero (rising for a positive amplitude). An asperity is (sector,
    # reader, first bit counted from the first data bit, length in bits, amplitude). It falls linearly to
    # zero over its length, or exponentially with a sixth value, its time constant in samples, and then
    # ends abruptly. It rises with a time constant of 2 bits, or with a seventh value, its rise time
    # constant in samples. A sixth value of None keeps the linear fall under a given rise.
    wander: list = field(default_factory=list)
    asperities: list = field(default_factory=list)

    # Formatter, in bits at the latest reader and in clocks for the gate lead
    lead: int = 96
    tail: int = 320
    pulse_lead: int = 208
    gate_lead: int = 4
    gate_tail: int = 16


@dataclass
class Sector:
    # gate_fall drops the gate when the latest reader reaches that data bit. gain_db is the
    # read-back gain error over the sector, and slip delays the sector's writing against the
    # bit grid of the track by a fraction of a bit, as a write splice does. mark_shift maps a
    # reader to a number of bits (1 to 4) by which that reader alone sees the sync mark late.
    # skew_step maps a reader to bits added to its skew from this sector's preamble on, as a
    # seek to another track can do. first_bits are the first data bits of every track, and the rest
    # are drawn.
    n: int = 2048
    data: np.ndarray | None = None
    first_bits: list | None = None
    preamble: int = 256
    postamble: int = 96
    gap: int = 0
    sync: int = DEFAULT_SYNC
    gate_gap: bool = False
    gate_fall: int | None = None
    pulse: bool = True
    gain_db: float = 0.0
    slip: float = 0.0
    mark_shift: dict | None = None
    skew_step: dict | None = None


def erf(x):
    # Abramowitz and Stegun 7.1.26, good to 1.5e-7
    sign = np.sign(x)
    x = np.abs(x)
    t = 1.0 / (1.0 + 0.3275911 * x)
    poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 + t * 1.061405429))))
    return sign * (1.0 - poly * np.exp(-x * x))


def two_t(length):
    return ((np.arange(length) % 4) < 2).astype(np.int8)


def sync_bits(pattern):
    return np.array([(pattern >> (SYNC_W - 1 - i)) & 1 for i in range(SYNC_W)], dtype=np.int8)


# Reader layout of every build as (positions in track pitches, width as the Gaussian sigma of the
# cross-track sensitivity, timing source of every reader), with track t centred at t. A source of None
# is the reader's own loop, and a number names the lead reader that it follows.
READER_LAYOUTS = {
    (2, 1): ((-0.15, 0.15), 0.35, (None, None)),
    (3, 1): ((-0.15, 0.0, 0.15), 0.35, (None, None, None)),
    (4, 1): ((-0.15, -0.05, 0.05, 0.15), 0.35, (None, None, None, None)),
    (2, 2): ((0.0, 1.0), 0.35, (None, None)),
    (3, 2): ((0.0, 0.5, 1.0), 0.35, (None, 0, None)),
    (4, 2): ((0.0, 1.0 / 3.0, 2.0 / 3.0, 1.0), 0.35, (None, 0, 3, None)),
    (3, 3): ((0.0, 1.0, 2.0), 0.35, (None, None, None)),
    (4, 3): ((0.0, 2.0 / 3.0, 4.0 / 3.0, 2.0), 0.35, (None, 0, 3, None)),
}
CARRY_WEIGHT = 0.1


def reader_layout(readers, tracks):
    if tracks > readers:
        raise ValueError(f"{readers} readers over {tracks} tracks: a build needs at least as many readers as tracks")
    positions, width, sources = READER_LAYOUTS[(readers, tracks)]
    return dict(positions=np.asarray(positions), width=width, sources=list(sources))


def cross_track_weights(chan):
    """Weights of every reader over the interferer below, the detected tracks and the interferer above."""
    layout_row = reader_layout(chan.readers, chan.tracks)
    pos = layout_row["positions"] if chan.reader_pos is None else np.asarray(chan.reader_pos, dtype=float)
    width = layout_row["width"] if chan.reader_width is None else chan.reader_width
    centres = np.arange(-1, chan.tracks + 1)
    dist = pos[:, None] - centres[None, :]
    weights = np.exp(-0.5 * (dist / width) ** 2)
    if not chan.interferers:
        weights[:, 0] = 0.0
        weights[:, -1] = 0.0
    return weights, pos


def carried_tracks(chan):
    """Detected tracks that each reader carries, those with a cross-track weight of at least 0.1."""
    weights, _ = cross_track_weights(chan)
    return [[t for t in range(chan.tracks) if weights[r, 1 + t] >= CARRY_WEIGHT] for r in range(chan.readers)]


def layout(chan, sectors, rng):
    """Write every track, two outer interferers included, as one bit string."""
    rows = chan.tracks + 2
    pieces = [np.tile(two_t(chan.lead), (rows, 1))]
    marks = []
    pos = chan.lead

    for sector in sectors:
        if sector.n % 32:
            raise ValueError("sector length must be a multiple of 32")
        data = rng.integers(0, 2, size=(rows, sector.n), dtype=np.int8)
        if sector.data is not None:
            given = np.asarray(sector.data, dtype=np.int8).reshape(-1, sector.n)
            data[1:1 + given.shape[0]] = given
        if sector.first_bits is not None:
            data[1:1 + chan.tracks, :len(sector.first_bits)] = sector.first_bits
        pre = np.tile(two_t(sector.preamble), (rows, 1))
        mark = np.tile(sync_bits(sector.sync), (rows, 1))
        post = np.tile(two_t(sector.postamble + sector.gap), (rows, 1))
        pieces += [pre, mark, data, post]
        marks.append(dict(preamble=pos, slip=sector.slip, gain=10.0 ** (sector.gain_db / 20.0),
                          sync=pos + sector.preamble,
                          data=pos + sector.preamble + SYNC_W,
                          end=pos + sector.preamble + SYNC_W + sector.n,
                          bits=data))
        pos += sector.preamble + SYNC_W + sector.n + sector.postamble + sector.gap

    pieces.append(np.tile(two_t(chan.tail), (rows, 1)))
    return np.concatenate(pieces, axis=1), marks


def readback(bits, jitter_pos, u, pw50):
    """Noise-free erf transition response of one track at bit positions u."""
    symbols = 2.0 * bits - 1.0
    step = np.diff(symbols, prepend=symbols[0]) * 0.5
    scale = 2.0 * np.sqrt(np.log(2.0)) / pw50
    half = int(np.ceil(2.5 * pw50)) + 2
    base = np.floor(u).astype(np.int64)
    last = len(bits) - 1
    k0 = np.clip(base - half, 0, last)
    k1 = np.clip(base + half, 0, last)
    out = 0.5 * (symbols[np.clip(k0 - 1, 0, last)] + symbols[k1])
    for offset in range(-half, half + 1):
        k = np.clip(base + offset, 0, last)
        inside = (base + offset >= k0) & (base + offset <= k1) & (base + offset > 0)
        edge = k - 0.5 + jitter_pos[k]
        out += np.where(inside, step[k] * erf(scale * (u - edge)), 0.0)
    return out


def pr121_symbol(t):
    """Symbol response 0.5 sinc(t) + 0.25 sinc(t - 1) + 0.25 sinc(t + 1), whose spectrum is cos^2."""
    return 0.5 * np.sinc(t) + 0.25 * (np.sinc(t - 1.0) + np.sinc(t + 1.0))


def readback_pr121(bits, jitter_pos, u, span=24):
    """Noise-free PR(1,2,1) read-back of one track at bit positions u, symbol k centred at u = k."""
    symbols = 2.0 * bits - 1.0
    base = np.floor(u).astype(np.int64)
    last = len(bits) - 1
    out = np.zeros(len(u))

    # Sum the symbols within the span, whose tails fall as the cube of the distance
    for offset in range(-span, span + 1):
        index = base + offset
        k = np.clip(index, 0, last)
        inside = (index >= 0) & (index <= last)
        out += np.where(inside, symbols[k] * pr121_symbol(u - k - jitter_pos[k]), 0.0)
    return out


def asperity_shape(x, length, amplitude, decay=None, rise_time=2.0):
    inside = (x >= 0) & (x < length)
    rise = 1.0 - np.exp(-np.maximum(x, 0.0) / rise_time)
    if decay is None:
        fall = 1.0 - np.maximum(x, 0.0) / length
    else:
        fall = np.exp(-np.maximum(x, 0.0) / decay)
    return np.where(inside, amplitude * rise * fall, 0.0)


def late_marks(track_bits, sectors, marks, reader):
    """The bits as one reader sees them, with its marks moved later where a sector asks for it.

    The preamble pattern runs on into the moved mark, and the mark's last bits cover the first data bits,
    so the reader finds its mark late while its data stays in place.
    """
    seen = track_bits
    for sector, mark in zip(sectors, marks):
        shift = int((sector.mark_shift or {}).get(reader, 0))
        if not shift:
            continue
        if not 0 < shift <= 4:
            raise ValueError("a mark can be moved by 1 to 4 bits")
        if seen is track_bits:
            seen = track_bits.copy()
        begin = mark["sync"]
        seen[:, begin + shift:begin + shift + SYNC_W] = track_bits[:, begin:begin + SYNC_W]
        seen[:, begin:begin + shift] = track_bits[:, begin - 4:begin - 4 + shift]
    return seen


def generate(chan, sectors, seed=1, keep_analog=False):
    """Return per-clock ADC samples, read gate, sector pulse and the truth."""
    rng = np.random.default_rng(seed)
    if isinstance(sectors, Sector):
        sectors = [sectors]
    readers = chan.readers
    skew = np.zeros(readers) if chan.skew is None else np.asarray(chan.skew, dtype=float)
    skew = skew - skew.min()

    # Add the skew steps of every sector and the ones before it
    steps = np.zeros((len(sectors), readers))
    running = np.zeros(readers)
    for i, sector in enumerate(sectors):
        for r, bits in (sector.skew_step or {}).items():
            if bits < 0:
                raise ValueError("a skew step must not be negative")
            running[int(r)] += bits
        steps[i] = running
    sector_skew = skew[None, :] + steps
    spread = sector_skew.max()
    for i, sector in enumerate(sectors):
        if np.ptp(sector_skew[i]) > 64:
            raise ValueError("skew spread exceeds 64 bits")
        if sector.postamble < chan.gate_tail + np.ptp(sector_skew[i]):
            raise ValueError("postamble shorter than the gate tail plus skew spread")
        if sector.preamble < chan.pulse_lead:
            raise ValueError("preamble shorter than the pulse lead")

    # Write the tracks
    track_bits, marks = layout(chan, sectors, rng)
    weights, reader_pos = cross_track_weights(chan)
    jitter_pos = rng.normal(0.0, chan.jitter, size=track_bits.shape) if chan.jitter else np.zeros(track_bits.shape)

    # Displace each sector's writing from its preamble to the next sector's
    bounds = [mark["preamble"] for mark in marks] + [track_bits.shape[1]]
    for mark, begin, end in zip(marks, bounds[:-1], bounds[1:]):
        jitter_pos[:, begin:end] += mark["slip"]

    # Pick sample instants
    bits_per_sample = chan.rate * (1.0 + chan.offset)
    total_bits = track_bits.shape[1] - 8
    samples = int(np.floor((total_bits - spread - chan.phase) / bits_per_sample))
    samples -= samples % LANES
    clocks = samples // LANES
    n = np.arange(samples)
    position = chan.phase + n * bits_per_sample

    # Read every reader
    analog = np.zeros((readers, samples))
    for r in range(readers):
        u = position - skew[r]
        span = np.clip(np.searchsorted(np.asarray(bounds[:-1]), u, side="right") - 1, 0, len(sectors) - 1)
        u = u - steps[span, r]
        seen = late_marks(track_bits, sectors, marks, r)
        signal = np.zeros(samples)
        for row in range(seen.shape[0]):
            if weights[r, row] > 1e-6 and chan.response == "pr121":
                signal += weights[r, row] * readback_pr121(seen[row], jitter_pos[row], u)
            elif weights[r, row] > 1e-6:
                signal += weights[r, row] * readback(seen[row], jitter_pos[row], u, chan.pw50)
        signal = signal + chan.asym * signal * signal
        level = chan.amplitude * signal
        for mark, begin, end in zip(marks, bounds[:-1], bounds[1:]):
            level = np.where((u >= begin) & (u < end), level * mark["gain"], level)
        level += chan.baseline
        for amplitude, period, *crossing in chan.wander:
            # Draw the phase in every case, so that a given crossing leaves the later draws as they were
            phase = rng.uniform(0, 2 * np.pi)
            if crossing:
                index, bit = crossing
                phase = -2.0 * np.pi * (marks[int(index)]["data"] + bit) / period
            level += amplitude * np.sin(2.0 * np.pi * u / period + phase)
        for index, reader, first, length, amplitude, *shape in chan.asperities:
            if reader == r:
                start = marks[index]["data"] + first
                # Take the time constants in bits at the sampling rate
                decay = shape[0] if shape else None
                scale = decay * bits_per_sample if decay is not None else None
                rise_time = shape[1] * bits_per_sample if len(shape) > 1 else 2.0
                level += asperity_shape(u - start, length, amplitude, scale, rise_time)
        analog[r] = level

    # Add noise and quantize
    if chan.snr_db is not None:
        sigma = chan.amplitude / 10.0 ** (chan.snr_db / 20.0)
        analog_noisy = analog + rng.normal(0.0, sigma, size=analog.shape)
    else:
        sigma = 0.0
        analog_noisy = analog
    adc = np.clip(np.floor(analog_noisy + 0.5), ADC_MIN, ADC_MAX).astype(np.int8)
    adc = adc.reshape(readers, clocks, LANES).transpose(1, 0, 2).copy()

    # Time the formatter against the latest reader of each sector
    def clock_at(bit, latest):
        sample = int(np.ceil((bit + latest - chan.phase) / bits_per_sample))
        return -(-max(0, sample) // LANES)

    def last_clock_before(bit, latest):
        sample = int(np.floor((bit + latest - chan.phase) / bits_per_sample))
        return (sample + 1) // LANES - 1

    gate = np.zeros(clocks, dtype=bool)
    pulse = np.zeros(clocks, dtype=bool)
    truth = []
    rise = None
    for i, (sector, mark) in enumerate(zip(sectors, marks)):
        slip = mark["slip"]
        latest = sector_skew[i].max()

        # Place the pulse in the last clock that the latest reader spends pulse_lead bits before its mark
        pulse_clock = last_clock_before(mark["sync"] + slip - chan.pulse_lead, latest)
        if sector.pulse:
            # Refuse a preamble that leaves no such clock inside it, because the acquisition would start in the gap
            if pulse_clock < clock_at(mark["preamble"] + slip, latest):
                raise ValueError(f"sector {i}: a preamble of {sector.preamble} bits leaves no clock in which the "
                                 f"latest reader is inside it and {chan.pulse_lead} bits before the mark")
            pulse[pulse_clock] = True
        if rise is None:
            rise = max(0, pulse_clock - chan.gate_lead)
        if sector.gate_fall is not None:
            fall = clock_at(mark["data"] + slip + sector.gate_fall, latest)
        elif sector.gate_gap or i == len(sectors) - 1:
            fall = clock_at(mark["end"] + slip - 1 + chan.gate_tail, latest)
        else:
            fall = None
        if fall is not None:
            gate[rise:min(fall, clocks)] = True
            rise = None
        bit_time = ((mark["data"] + slip + np.arange(sector.n)[None, :] + sector_skew[i][:, None] - chan.phase)
                    / bits_per_sample)
        truth.append(dict(
            n=sector.n,
            data=mark["bits"][1:1 + chan.tracks].copy(),
            interferers=mark["bits"][[0, -1]].copy(),
            sync=sector.sync,
            preamble=sector.preamble,
            pulse_clock=pulse_clock if sector.pulse else None,
            fall_clock=fall,
            gate_fall=sector.gate_fall,
            data_start=mark["data"],
            bit_time=bit_time,
        ))
    if rise is not None:
        gate[rise:] = True

    result = dict(
        adc=adc,
        gate=gate,
        pulse=pulse,
        sectors=truth,
        skew=skew - skew[0],
        weights=weights,
        reader_pos=reader_pos,
        sigma=sigma,
        bits_per_sample=bits_per_sample,
        track_bits=track_bits,
    )
    if keep_analog:
        result["analog"] = analog
        result["analog_noisy"] = analog_noisy
    return result


def bit_response(pw50, taps=3):
    """Samples of the isolated bit response at bit centres 0, 1, 2, ..."""
    scale = 2.0 * np.sqrt(np.log(2.0)) / pw50
    k = np.arange(taps)
    return 0.5 * (erf(scale * (k + 0.5)) - erf(scale * (k - 0.5)))


def channel_response(chan, taps=3):
    """Samples of the channel's isolated bit response at bit centres 0, 1, 2, ..."""
    if chan.response == "pr121":
        return pr121_symbol(np.arange(taps, dtype=float))
    if chan.response != "erf":
        raise ValueError(f"unknown channel response {chan.response}")
    return bit_response(chan.pw50, taps)


def lone_tap_settings(chan, tap, target, mem=4):
    """Equalizer start as a partial shadow set: a lone centre tap on the reader that sees each track most,
    and a target padded with zeros to mem coefficients."""
    if any(target[mem:]):
        raise ValueError(f"target {list(target)} has more than {mem} coefficients")
    weights, _ = cross_track_weights(chan)
    coefs = (list(target) + [0] * mem)[:mem]
    eq = []
    for t in range(chan.tracks):
        taps = np.zeros((chan.readers, EQ_TAPS), dtype=np.int64)
        taps[int(np.argmax(weights[:, 1 + t])), CENTRE] = tap
        eq.append(dict(taps=taps, target=np.asarray(coefs, dtype=np.int64)))
    return dict(eq=eq)


def hangover_for_rate(rate):
    """The asperity hangover that the front end's settings table gives for a rate, in samples."""
    if rate < 0.65:
        return 112
    if rate < 0.85:
        return 64
    return 16


def matched_settings(chan, level=64, mem=4, target=(1.5, 0.75), seed=7, own_reader=False):
    """Register values that suit the channel as a partial shadow set: the
    front-end gain, the asperity hangover of the rate, the NCO step and loop
    shifts, the nominal target and a least-squares equalizer
    start point toward a monic target, with the ADC rounding noise as its
    noise term. With own_reader, each track's equalizer uses only the reader
    nearest the track, fitted to that track alone."""
    pulse = channel_response(chan)
    weights, positions = cross_track_weights(chan)
    main = weights[:, 1:1 + chan.tracks].max(axis=1)
    peak = chan.amplitude * main.max() * (pulse[0] + 2 * pulse[1])
    gain = int(round(1024 * level / (4.0 * peak)))
    nominal = [level // 4, level // 2, level // 4]

    # Model each reader as its timing loop delivers it, one bit late
    # Every reader starts from the one gain register and its gain loop moves slowly, so a reader between
    # two tracks is modelled at that gain and not normalized to either track.
    rng = np.random.default_rng(seed)
    length = 4000
    symbols = 2.0 * rng.integers(0, 2, size=(chan.tracks + 2, length)) - 1.0
    span = np.concatenate([pulse[:0:-1], pulse])
    reader_y = np.zeros((chan.readers, length))
    scale = level / (main.max() * (pulse[0] + 2 * pulse[1]))
    for r in range(chan.readers):
        for row in range(chan.tracks + 2):
            response = np.convolve(symbols[row], span, mode="same")
            reader_y[r] += scale * weights[r, row] * np.roll(response, 1)

    # Solve every track's FIR over all readers toward the target
    coefs = np.zeros(mem)
    coefs[:len(target)] = target[:mem]
    eq = []
    rows = np.arange(16, length - 16)
    columns = np.stack([reader_y[r, rows + CENTRE - k] for r in range(chan.readers) for k in range(EQ_TAPS)], axis=1)
    # Weigh the taps by the ADC rounding noise of every reader, in the units of reader_y. A fit without noise
    # sets two straddling readers over the same tracks against each other with taps far beyond the register
    # range. The channel noise is left out, because at a low SNR the smaller taps that it gives cost more
    # wrong bits at the start of a sector than they save.
    noise = (level / peak) ** 2 / 12.0
    gram = columns.T @ columns + len(rows) * noise * np.eye(columns.shape[1])
    for t in range(chan.tracks):
        a = symbols[1 + t]
        wanted = 32.0 * (a[rows] + sum(coefs[i] * a[rows - 1 - i] for i in range(mem)))
        if own_reader:
            # Leave the neighbour tracks out of the fit, so that they reach the track's samples through the target
            nearest = int(np.argmin(np.abs(positions - t)))
            own = scale * weights[nearest, 1 + t] * np.roll(np.convolve(a, span, mode="same"), 1)
            single = np.stack([own[rows + CENTRE - k] for k in range(EQ_TAPS)], axis=1)
            solution = np.zeros((chan.readers, EQ_TAPS))
            solution[nearest] = np.linalg.solve(single.T @ single + len(rows) * noise * np.eye(EQ_TAPS),
                                                single.T @ wanted)
        else:
            solution = np.linalg.solve(gram, columns.T @ wanted)
        taps = np.round(256 * solution).astype(np.int64).reshape(chan.readers, EQ_TAPS)

        # Refuse taps beyond the register range, because clipped taps no longer equalize the track
        if taps.min() < -512 or taps.max() > 511:
            raise ValueError(f"track {t}: the equalizer fit needs taps from {taps.min()} to {taps.max()}, "
                             f"beyond the range -512 to 511")
        eq.append(dict(taps=taps, target=np.round(32 * coefs).astype(np.int64)))
    return dict(
        fe=dict(gain=min(gain, 4095), ta_hangover=hangover_for_rate(chan.rate)),
        itr=dict(step=int(round(65536.0 / chan.rate)), nominal=nominal, kp_shift=5 if chan.rate > 0.7 else 4,
                 ki_shift=5 if chan.rate > 0.7 else 4, kp_pre_shift=5 if chan.rate > 0.7 else 3,
                 ki_pre_shift=4 if chan.rate > 0.7 else 2),
        eq=eq,
    )
