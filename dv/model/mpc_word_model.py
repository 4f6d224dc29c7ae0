NUM_STAGES = 4
NUM_CLASSES = 3
E_BITS = 48
FULL_SCALE = (1 << E_BITS) - 1
TRIM_BITS = 49
WINDOW = 64
BIAS_FRACTION = 8
FRACTION_BITS = 32


def channel_class(channel):
    if channel < 32:
        return 0
    if channel < 56:
        return 1
    return 2


def magnitude(amplitude):
    amplitude &= 0xFFFF
    return (0x10000 - amplitude) if amplitude & 0x8000 else amplitude


def rne(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def rnes(value, shift):
    # python shifts floor negative values, so the same rule holds for both signs
    return rne(value, shift)


def saturate(value):
    return min(value, FULL_SCALE)


def clamp(value, low, high):
    return max(low, min(value, high))


def pulse_product(amplitude, duration, coefficient):
    return magnitude(amplitude) ** 2 * duration * coefficient


def pulse_energy(amplitude, duration, coefficient, shift):
    return saturate(rne(pulse_product(amplitude, duration, coefficient), shift))


def layer_energy(pulses, coef, shift):
    total = [0] * NUM_STAGES
    for channel, amplitude, duration in pulses:
        for stage in range(NUM_STAGES):
            energy = pulse_energy(amplitude, duration, coef[stage][channel], shift[stage])
            total[stage] = saturate(total[stage] + energy)
    return total


def class_counts(channels):
    counts = [0] * NUM_CLASSES
    for channel in set(channels):
        counts[channel_class(channel)] += 1
    return counts


# planning slack of the wake rule (8) and the gating delay after the layer ends (2)
SPAN_MARGIN = 10
# a previous layer shorter than this keeps none of the layer's generators
KEEP_LENGTH = 24
KEEP_SLACK = 24


def wake_window(count):
    return 32 * ((count + 3) // 4) + 32


def bias_span(counts, length, lead):
    return length + lead + wake_window(sum(counts)) + SPAN_MARGIN


# previous is None for the first layer after a reset, else the channels and length of the
# layer closed just before
def kept_counts(channels, previous):
    kept = [0] * NUM_CLASSES
    if previous is not None:
        earlier, earlier_length = previous
        if earlier_length >= KEEP_LENGTH:
            kept = class_counts(set(channels) & set(earlier))
    fresh = [n - k for n, k in zip(class_counts(channels), kept)]
    return kept, fresh


def layer_reach(channels, lead, previous):
    _, fresh = kept_counts(channels, previous)
    return lead + wake_window(sum(fresh)) + KEEP_SLACK


def kept_spans(channels, length, lead, previous):
    kept, fresh = kept_counts(channels, previous)
    window = wake_window(sum(fresh))
    fresh_span = length + lead + window + SPAN_MARGIN
    earlier_length = previous[1] if previous is not None else 0
    gap = min(max(lead + window + KEEP_SLACK - earlier_length, 0), lead + window)
    return kept, fresh, length + SPAN_MARGIN + gap, fresh_span


def ceil_shift(value, shift):
    return -((-value) >> shift)


def layer_bias(channels, length, lead, bias):
    counts = class_counts(channels)
    if sum(counts) == 0:
        return [0] * NUM_STAGES
    span = bias_span(counts, length, lead)
    # one LSB for every window the charge can touch covers the rounding of bias_w
    windows = span // WINDOW + 2
    result = []
    for stage in range(NUM_STAGES):
        power = sum(counts[k] * bias[stage][k] for k in range(NUM_CLASSES))
        if power == 0:
            result.append(0)
        else:
            result.append(saturate(ceil_shift(power * span, BIAS_FRACTION) + windows))
    return result


def layer_kept(channels, length, lead, bias, previous):
    if not channels:
        return [0] * NUM_STAGES
    kept, fresh, kept_span, fresh_span = kept_spans(channels, length, lead, previous)
    windows = fresh_span // WINDOW + 2
    result = []
    for stage in range(NUM_STAGES):
        kept_power = sum(kept[k] * bias[stage][k] for k in range(NUM_CLASSES))
        fresh_power = sum(fresh[k] * bias[stage][k] for k in range(NUM_CLASSES))
        if kept_power + fresh_power == 0:
            result.append(0)
        else:
            total = kept_power * kept_span + fresh_power * fresh_span
            result.append(saturate(ceil_shift(total, BIAS_FRACTION) + windows))
    return result


def window_bias(awake, bias):
    result = []
    for stage in range(NUM_STAGES):
        power = sum(awake[k] * bias[stage][k] for k in range(NUM_CLASSES))
        result.append(saturate(rne(power, BIAS_FRACTION)))
    return result


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Thermal:
    def __init__(self, section2=True, trim=True):
        self.section2 = section2
        self.trim_enable = trim
        self.h1 = [0] * NUM_STAGES
        self.h2 = [0] * NUM_STAGES
        self.trim = [0] * NUM_STAGES
        self.model = [0] * NUM_STAGES

    def copy_state(self):
        return (list(self.h1), list(self.h2), list(self.trim), list(self.model))

    def set_state(self, state):
        self.h1, self.h2, self.trim, self.model = (list(part) for part in state)

    def has_second(self, stage):
        return self.section2 and stage >= 2

    def update(self, deposit, samples, params):
        for stage in range(NUM_STAGES):
            out1 = rne(self.h1[stage] * params.c1[stage], FRACTION_BITS)
            self.h1[stage] = saturate(self.h1[stage] - out1 + deposit[stage])
            if self.has_second(stage):
                out2 = rne(self.h2[stage] * params.c2[stage], FRACTION_BITS)
                self.h2[stage] = saturate(self.h2[stage] - out2 + out1)
            else:
                self.h2[stage] = 0

            stored = self.h1[stage] + self.h2[stage]
            if self.trim_enable and stage in samples:
                reading = max(samples[stage] - params.trim_base[stage], 0)
                error = reading * params.trim_gain[stage] - stored
                step = rnes(error, params.trim_shift[stage])
                limit = params.trim_limit[stage]
                self.trim[stage] = clamp(self.trim[stage] + step, -limit, limit)
            elif not self.trim_enable:
                self.trim[stage] = 0
            self.model[stage] = clamp(stored + self.trim[stage], 0, FULL_SCALE)
        return self.copy_state()


def projection(model, pending, owed, energy, bias):
    return [model[s] + pending[s] + owed[s] + energy[s] + bias[s] for s in range(NUM_STAGES)]


def over_budget(project, budget):
    return [project[s] > budget[s] for s in range(NUM_STAGES)]
