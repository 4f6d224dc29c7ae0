import numpy as np

from mpc_word_model import FULL_SCALE, NUM_STAGES, bias_span, class_counts, kept_spans, magnitude

FRACTION = 2.0**-32
BIAS_UNIT = 2.0**-8


def pulse_energy(amplitude, duration, coefficient, shift):
    return float(magnitude(amplitude)) ** 2 * duration * coefficient * 2.0**-shift


def layer_energy(pulses, coef, shift):
    if not pulses:
        return np.zeros(NUM_STAGES)
    table = np.asarray(coef, dtype=np.float64)
    channels = np.array([p[0] for p in pulses])
    size = np.array([float(magnitude(p[1])) ** 2 * p[2] for p in pulses])
    scale = 2.0 ** -np.asarray(shift, dtype=np.float64)
    total = (table[:, channels] * size[np.newaxis, :]).sum(axis=1) * scale
    return np.minimum(total, FULL_SCALE)


def layer_bias(channels, length, lead, bias):
    counts = class_counts(channels)
    if sum(counts) == 0:
        return np.zeros(NUM_STAGES)
    span = bias_span(counts, length, lead)
    power = np.asarray(bias, dtype=np.float64) @ np.asarray(counts, dtype=np.float64)
    return np.minimum(power * span * BIAS_UNIT, FULL_SCALE)


def layer_kept(channels, length, lead, bias, previous):
    if not channels:
        return np.zeros(NUM_STAGES)
    kept, fresh, kept_span, fresh_span = kept_spans(channels, length, lead, previous)
    table = np.asarray(bias, dtype=np.float64)
    power = (table @ np.asarray(kept, dtype=np.float64) * kept_span
             + table @ np.asarray(fresh, dtype=np.float64) * fresh_span)
    return np.minimum(power * BIAS_UNIT, FULL_SCALE)


def window_bias(awake, bias):
    power = np.asarray(bias, dtype=np.float64) @ np.asarray(awake, dtype=np.float64)
    return np.minimum(power * BIAS_UNIT, FULL_SCALE)


class Thermal:

    def __init__(self, section2=True, trim=True):
        self.section2 = section2
        self.trim_enable = trim
        self.h1 = np.zeros(NUM_STAGES)
        self.h2 = np.zeros(NUM_STAGES)
        self.trim = np.zeros(NUM_STAGES)
        self.model = np.zeros(NUM_STAGES)
        self.second = np.array([section2 and s >= 2 for s in range(NUM_STAGES)])

    def copy_state(self):
        return (self.h1.copy(), self.h2.copy(), self.trim.copy(), self.model.copy())

    def set_state(self, state):
        self.h1, self.h2, self.trim, self.model = (np.array(part, dtype=np.float64)
                                                   for part in state)

    def update(self, deposit, samples, params):
        c1 = np.asarray(params.c1, dtype=np.float64) * FRACTION
        c2 = np.asarray(params.c2, dtype=np.float64) * FRACTION
        out1 = self.h1 * c1
        self.h1 = np.minimum(self.h1 - out1 + np.asarray(deposit, dtype=np.float64), FULL_SCALE)
        out2 = self.h2 * c2
        self.h2 = np.where(self.second, np.minimum(self.h2 - out2 + out1, FULL_SCALE), 0.0)

        stored = self.h1 + self.h2
        if self.trim_enable:
            for stage, code in samples.items():
                reading = max(code - params.trim_base[stage], 0) * float(params.trim_gain[stage])
                step = (reading - stored[stage]) * 2.0**-params.trim_shift[stage]
                limit = float(params.trim_limit[stage])
                self.trim[stage] = min(max(self.trim[stage] + step, -limit), limit)
        else:
            self.trim[:] = 0.0
        self.model = np.clip(stored + self.trim, 0.0, FULL_SCALE)
        return self.copy_state()


def margin(project, budget):
    ratios = [(budget[s] - project[s]) / max(budget[s], 1) for s in range(NUM_STAGES)]
    return min(ratios)

