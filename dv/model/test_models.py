#!/usr/bin/env python3
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_trace  # noqa: E402
import mpc_float_model as real  # noqa: E402
import mpc_word_model as word  # noqa: E402
from mpc_registers import (ADDR_COOLDOWN, ADDR_CTRL, COEF_BASE, OFS_BIAS,  # noqa: E402
                           OFS_BUDGET_HI, OFS_BUDGET_LO, OFS_C1, Params, RegisterFile, copy_group,
                           stage_address)
from mpc_trace import load  # noqa: E402

FULL = word.FULL_SCALE


def test_rne_ties():
    assert word.rne(5, 0) == 5
    assert word.rne(3, 1) == 2
    assert word.rne(5, 1) == 2
    assert word.rne(7, 2) == 2
    assert word.rne(6, 2) == 2
    assert word.rne(10, 2) == 2
    assert word.rne(9, 2) == 2
    assert word.rne(11, 2) == 3
    assert word.rnes(-3, 1) == -2
    assert word.rnes(-5, 1) == -2
    assert word.rnes(-6, 2) == -2
    assert word.rnes(-10, 2) == -2
    assert word.rnes(-11, 2) == -3
    assert word.rnes(-1, 63) == 0


def test_rne_against_fraction():
    rng = random.Random(1)
    for _ in range(20000):
        shift = rng.randrange(0, 64)
        value = rng.randrange(-(1 << 70), 1 << 70)
        exact = Fraction(value, 1 << shift)
        result = word.rnes(value, shift)
        assert abs(result - exact) <= Fraction(1, 2)
        if abs(result - exact) == Fraction(1, 2):
            assert result % 2 == 0


def test_magnitude():
    assert word.magnitude(0x8000) == 32768
    assert word.magnitude(0xFFFF) == 1
    assert word.magnitude(0x7FFF) == 32767


def test_full_scale_product():
    product = word.pulse_product(0x8000, 0xFFFF, (1 << 18) - 1)
    assert product < 1 << 64
    assert word.pulse_energy(0x8000, 0xFFFF, (1 << 18) - 1, 0) == FULL
    assert word.pulse_energy(0x8000, 0xFFFF, (1 << 18) - 1, 16) < FULL


def random_pulses(rng, count):
    return [(rng.randrange(64), rng.randrange(1 << 16), rng.randrange(1, 64))
            for _ in range(count)]


def test_layer_energy_against_float():
    rng = random.Random(2)
    for _ in range(300):
        coef = [[rng.randrange(1 << 18) for _ in range(64)] for _ in range(4)]
        shift = [rng.randrange(16, 40) for _ in range(4)]
        pulses = random_pulses(rng, rng.randrange(0, 257))
        fixed = word.layer_energy(pulses, coef, shift)
        floating = real.layer_energy(pulses, coef, shift)
        for s in range(4):
            if fixed[s] < FULL:
                bound = 0.5 * len(pulses) + 1e-9 * max(fixed[s], 1)
                assert abs(fixed[s] - floating[s]) <= bound


def test_layer_bias():
    bias = [[256, 512, 768]] * 4
    channels = [0, 1, 40, 60, 60]
    counts = word.class_counts(channels)
    assert counts == [2, 1, 1]
    span = 100 + 64 + 32 * 1 + 32 + 10
    power = (2 * 256 + 512 + 768) * span // 256
    expected = power + span // 64 + 2
    assert word.layer_bias(channels, 100, 64, bias) == [expected] * 4
    assert word.layer_bias([], 100, 64, bias) == [0] * 4
    floating = real.layer_bias(channels, 100, 64, bias)
    assert abs(floating[0] - power) < 1e-6


def test_layer_bias_rounds_up():
    span = 7 + 64 + 64 + 10
    assert word.layer_bias([3], 7, 64, [[1, 0, 0]] * 4) == [1 + span // 64 + 2] * 4
    assert word.layer_bias([3], 7, 64, [[256, 0, 0]] * 4) == [span + span // 64 + 2] * 4
    assert word.layer_bias([3], 7, 64, [[257, 0, 0]] * 4) == [span + 1 + span // 64 + 2] * 4
    # a layer with zero bias power still holds one LSB for each window it can touch
    assert word.layer_bias([3, 40], 1000, 0, [[0, 0, 0]] * 4) == [0] * 4
    top = word.layer_bias(list(range(64)), 65535, 65535, [[0xFFFF] * 3] * 4)
    span = 65535 + 65535 + 32 * 16 + 32 + 10
    assert top == [-(-64 * 0xFFFF * span // 256) + span // 64 + 2] * 4
    assert word.ceil_shift(0, 8) == 0
    assert word.ceil_shift(256, 8) == 1
    assert word.ceil_shift(257, 8) == 2


def test_layer_bias_covers_window_rounding():
    # one layer awake for B cycles from any phase never deposits more than G, and the
    # estimate without the per-window LSB is seen to fall short
    rng = random.Random(5)
    short = 0
    for _ in range(4000):
        channels = rng.sample(range(64), rng.randrange(1, 9))
        bias = [[rng.randrange(1 << 16) for _ in range(3)] for _ in range(4)]
        if rng.random() < 0.5:
            bias = [[rng.randrange(1, 4) * 85 for _ in range(3)] for _ in range(4)]
        length = rng.randrange(1, 300)
        lead = rng.randrange(0, 200)
        counts = word.class_counts(channels)
        span = word.bias_span(counts, length, lead)
        estimate = word.layer_bias(channels, length, lead, bias)
        phase = rng.randrange(64)
        deposited = [0] * 4
        cycle = phase
        left = span
        while left:
            inside = min(left, 64 - cycle % 64)
            awake = [c * inside for c in counts]
            for s, value in enumerate(word.window_bias(awake, bias)):
                deposited[s] += value
            cycle += inside
            left -= inside
        for s in range(4):
            assert deposited[s] <= estimate[s], (channels, length, lead, phase, s)
            power = sum(counts[k] * bias[s][k] for k in range(3))
            if deposited[s] > word.rne(power * span, 8):
                short += 1
    assert short > 0


def test_layer_kept_hand_worked():
    bias = [[256, 512, 768]] * 4
    channels = [0, 1, 40, 60]
    full = word.layer_bias(channels, 50, 64, bias)
    assert full == [1316 + 2 + 2] * 4

    # nothing shared, or no previous layer: V is W and GK is G
    for previous in (None, ([5, 6, 33], 100)):
        assert word.layer_kept(channels, 50, 64, bias, previous) == full
        assert word.layer_reach(channels, 64, previous) == 64 + 64 + 24

    # all shared: V = 32, BK = 60 + (120 - 100), BW = 156
    previous = ([0, 1, 40, 60, 7], 100)
    assert word.kept_counts(channels, previous) == ([2, 1, 1], [0, 0, 0])
    assert word.layer_kept(channels, 50, 64, bias, previous) == [560 + 2 + 2] * 4
    assert word.layer_reach(channels, 64, previous) == 120

    # one XY and the readout channel shared: V = 64, BK = 60 + 122, BW = 188
    previous = ([1, 60], 30)
    assert word.kept_counts(channels, previous) == ([1, 0, 1], [1, 1, 0])
    assert word.layer_kept(channels, 50, 64, bias, previous) == [
        (1024 * 182 + 768 * 188) // 256 + 2 + 2] * 4
    assert word.layer_reach(channels, 64, previous) == 152


def test_layer_kept_previous_length():
    bias = [[256, 512, 768]] * 4
    channels = [0, 1, 40, 60]
    full = word.layer_bias(channels, 50, 64, bias)
    assert word.layer_kept(channels, 50, 64, bias, (channels, 23)) == full
    assert word.layer_reach(channels, 64, (channels, 23)) == 152
    assert word.layer_kept(channels, 50, 64, bias, (channels, 24)) == [1792 * 156 // 256 + 4] * 4
    assert word.layer_reach(channels, 64, (channels, 24)) == 120
    # a previous layer that outlasts the reach leaves no start gap
    assert word.layer_kept(channels, 50, 64, bias, (channels, 1000)) == [1792 * 60 // 256 + 4] * 4


def test_layer_kept_large_lead():
    bias = [[256, 512, 768]] * 4
    channels = [0, 1, 40, 60]
    kept = word.layer_kept(channels, 50, 60000, bias, (channels, 100))
    kept_span = 50 + 10 + 60000 + 32 + 24 - 100
    fresh_span = 50 + 60000 + 32 + 10
    assert kept == [-(-1792 * kept_span // 256) + fresh_span // 64 + 2] * 4
    assert word.layer_reach(channels, 60000, (channels, 100)) == 60056
    assert kept[0] < word.layer_bias(channels, 50, 60000, bias)[0]
    floating = real.layer_kept(channels, 50, 60000, bias, (channels, 100))
    assert abs(floating[0] - 1792 * kept_span / 256) < 1e-6


def test_layer_kept_zero_and_saturation():
    previous = (list(range(64)), 500)
    assert word.layer_kept([], 50, 64, [[256] * 3] * 4, previous) == [0] * 4
    # a stage whose biases are zero for the layer's classes, kept or not
    bias = [[0, 0, 0], [0, 256, 0], [256, 0, 0], [0, 0, 0]]
    kept = word.layer_kept([2, 3], 50, 64, bias, ([2, 3], 500))
    assert kept[0] == 0 and kept[1] == 0 and kept[2] > 0 and kept[3] == 0
    huge = [[1 << 40] * 3] * 4
    assert word.layer_kept(list(range(64)), 65535, 65535, huge, previous) == [FULL] * 4


def test_layer_kept_never_above_full():
    rng = random.Random(7)
    equal = 0
    for _ in range(20000):
        channels = rng.sample(range(64), rng.randrange(0, 17))
        earlier = rng.sample(range(64), rng.randrange(0, 17))
        if rng.random() < 0.5:
            earlier += rng.sample(channels, rng.randrange(0, len(channels) + 1))
        previous = None if rng.random() < 0.05 else (earlier, rng.randrange(1, 400))
        bias = [[rng.randrange(1 << 16) for _ in range(3)] for _ in range(4)]
        length = rng.randrange(1, 1 << 16)
        lead = rng.choice([0, 64, rng.randrange(1 << 16)])
        full = word.layer_bias(channels, length, lead, bias)
        kept = word.layer_kept(channels, length, lead, bias, previous)
        assert all(k <= f for k, f in zip(kept, full)), (channels, previous, length, lead)
        shared, _ = word.kept_counts(channels, previous)
        if sum(shared) == 0:
            assert kept == full
            equal += 1
    assert equal > 0


def test_layer_kept_covers_window_rounding():
    # kept generators awake for BK cycles inside the BW cycles of the others, from any phase,
    # never deposit more than GK, and the estimate without the per-window LSB falls short
    rng = random.Random(8)
    short = 0
    for _ in range(4000):
        channels = rng.sample(range(64), rng.randrange(1, 9))
        earlier = rng.sample(channels, rng.randrange(1, len(channels) + 1))
        earlier += rng.sample(range(64), rng.randrange(0, 4))
        previous = (earlier, rng.randrange(24, 400))
        bias = [[rng.randrange(1 << 16) for _ in range(3)] for _ in range(4)]
        if rng.random() < 0.5:
            bias = [[rng.randrange(1, 4) * 85 for _ in range(3)] for _ in range(4)]
        length = rng.randrange(1, 300)
        lead = rng.randrange(0, 200)
        kept, fresh, kept_span, fresh_span = word.kept_spans(channels, length, lead, previous)
        estimate = word.layer_kept(channels, length, lead, bias, previous)
        phase = rng.randrange(64)
        kept_from = phase + rng.randrange(fresh_span - kept_span + 1)
        awake = {}
        for cycle in range(phase, phase + fresh_span):
            counts = list(fresh)
            if kept_from <= cycle < kept_from + kept_span:
                counts = [a + b for a, b in zip(counts, kept)]
            held = awake.setdefault(cycle // 64, [0] * 3)
            awake[cycle // 64] = [a + b for a, b in zip(held, counts)]
        deposited = [0] * 4
        for counts in awake.values():
            for s, value in enumerate(word.window_bias(counts, bias)):
                deposited[s] += value
        for s in range(4):
            assert deposited[s] <= estimate[s], (channels, previous, length, lead, phase, s)
            power = (sum(kept[k] * bias[s][k] for k in range(3)) * kept_span +
                     sum(fresh[k] * bias[s][k] for k in range(3)) * fresh_span)
            if deposited[s] > word.rne(power, 8):
                short += 1
    assert short > 0


def test_window_bias_ties():
    bias = [[1, 0, 0], [3, 0, 0], [128, 0, 0], [384, 0, 0]]
    assert word.window_bias([128, 0, 0], bias) == [0, 2, 64, 192]
    assert word.window_bias([1, 0, 0], bias) == [0, 0, 0, 2]


def make_params(rng):
    p = Params()
    p.c1 = [rng.randrange(1 << 32) for _ in range(4)]
    p.c2 = [rng.randrange(1 << 32) for _ in range(4)]
    p.trim_base = [rng.randrange(1 << 12) for _ in range(4)]
    p.trim_gain = [rng.randrange(1 << 24) for _ in range(4)]
    p.trim_shift = [rng.randrange(0, 8) for _ in range(4)]
    p.trim_limit = [rng.randrange(1 << 40) for _ in range(4)]
    return p


def test_thermal_against_float():
    rng = random.Random(3)
    for section2 in (True, False):
        for trim in (True, False):
            fixed = word.Thermal(section2, trim)
            floating = real.Thermal(section2, trim)
            params = make_params(rng)
            worst = 0.0
            for window in range(3000):
                deposit = [rng.randrange(1 << 36) for _ in range(4)]
                samples = {}
                if rng.random() < 0.3:
                    samples[rng.randrange(4)] = rng.randrange(1 << 16)
                a = fixed.update(deposit, samples, params)
                b = floating.update(deposit, samples, params)
                # the trim feeds its own rounding back, so the float state is reloaded each
                # window and only the error of one update is compared
                floating.set_state(a)
                for part in (0, 1, 3):
                    for s in range(4):
                        worst = max(worst, abs(a[part][s] - b[part][s]))
            assert worst <= 2.0, worst
            if not section2:
                assert fixed.h2 == [0] * 4
            if not trim:
                assert fixed.trim == [0] * 4


def test_thermal_long_time_constant():
    params = Params()
    params.c1 = [611] * 4
    fixed = word.Thermal(True, False)
    floating = real.Thermal(True, False)
    fixed.update([1 << 44] * 4, {}, params)
    floating.update([1 << 44] * 4, {}, params)
    previous = fixed.h1[0]
    for _ in range(5000):
        fixed.update([0] * 4, {}, params)
        floating.update([0] * 4, {}, params)
        assert fixed.h1[0] < previous
        previous = fixed.h1[0]
    assert abs(fixed.h1[0] - floating.h1[0]) <= 0.5 * 5001
    assert abs(fixed.h1[0] - floating.h1[0]) <= FULL / 2**16


def test_trim_clamp_and_sign():
    params = Params()
    params.trim_gain = [1 << 20] * 4
    params.trim_limit = [1000] * 4
    params.trim_shift = [4] * 4
    fixed = word.Thermal(True, True)
    fixed.update([0] * 4, {0: 100, 1: 0}, params)
    assert fixed.trim[0] == 1000
    assert fixed.trim[1] == 0
    fixed.update([1 << 40] * 4, {1: 0}, params)
    assert fixed.trim[1] == -1000
    assert fixed.model[1] == (1 << 40) - 1000


def test_register_strobes():
    registers = RegisterFile(True, True)
    address = stage_address(1, OFS_BUDGET_HI)
    registers.write(address, 0x1234_5678, 0x1)
    assert registers.read(address) == 0xFF78
    registers.write(address, 0x0000_0000, 0x2)
    assert registers.read(address) == 0x0078
    assert registers.params().budget[1] == (0x78 << 32) | 0xFFFFFFFF
    trimless = RegisterFile(True, False)
    trimless.write(stage_address(0, 0x20), 0xFFFF, 0xF)
    assert trimless.params().trim_gain[0] == 0
    single = RegisterFile(False, True)
    single.write(stage_address(2, 0x0C), 5, 0xF)
    assert single.params().c2[2] == 0


def owed_model(early=True):
    if early:
        return check_trace.Owed([0] * 4, 1, -check_trace.FREE_SLACK - 1)
    return check_trace.Owed([0] * 4, check_trace.BIAS_LATENCY + 1, check_trace.FREE_SLACK)


def test_owed_queue_front_first():
    model = owed_model()
    model.admit(10, "a", [5] * 4, [100] * 4)
    model.admit(20, "b", [7] * 4, [200] * 4)
    model.leave(300, "a")
    model.free("a", 299)
    for window in range(6):
        model.take(64 * window + 71, [60] * 4)
    line = model.build()
    assert line.at(15) == [105] * 4
    assert line.at(25) == [312] * 4
    # the second bias_w drains a and goes on into b
    assert line.at(72) == [252] * 4
    assert line.at(136) == [192] * 4
    assert line.at(264) == [72] * 4
    assert line.at(300) == [67] * 4
    assert line.at(328) == [7] * 4
    # a stays at the front, empty, until the second bias_w after its free in 299
    assert model.released == [(392, "a", [0] * 4)]
    assert model.dry == [(391, [60] * 4)]
    assert [entry[0] for entry in model.queue] == ["b"]


def test_owed_release_after_two_windows():
    model = owed_model()
    model.admit(0, "a", [0] * 4, [1000] * 4)
    model.admit(5, "b", [0] * 4, [1000] * 4)
    model.free("a", 100)
    model.free("b", 110)
    for window in range(3):
        model.take(64 * window + 71, [10] * 4)
    line = model.build()
    assert line.at(72) == [1990] * 4
    assert line.at(136) == [1980] * 4
    # both freed before the bias_w of 135, so both leave with the one of 199
    assert line.at(199) == [1980] * 4
    assert line.at(200) == [0] * 4
    assert [(time, key) for time, key, _ in model.released] == [(200, "a"), (200, "b")]
    assert model.released[0][2] == [970] * 4
    assert model.released[1][2] == [1000] * 4
    assert not model.dry


def test_owed_discard_holds_bias():
    model = owed_model()
    model.admit(0, "a", [40] * 4, [100] * 4)
    model.admit(1, "b", [30] * 4, [80] * 4)
    # b is discarded in 20 behind the running a, a ends in 500
    model.leave(20, "b")
    model.leave(501, "a")
    model.free("a", 500)
    model.free("b", 500)
    for window in range(10):
        model.take(64 * window + 7, [0] * 4)
    line = model.build()
    assert line.at(19) == [250] * 4
    assert line.at(20) == [220] * 4
    assert line.at(501) == [180] * 4
    assert line.at(519) == [180] * 4
    assert line.at(583) == [180] * 4
    assert line.at(584) == [0] * 4


def test_owed_free_near_bias():
    # a free two cycles after the bias_w may have come before it
    early = owed_model(True)
    late = owed_model(False)
    for model in (early, late):
        model.admit(0, "a", [0] * 4, [10] * 4)
        model.free("a", 73)
        for window in range(4):
            model.take(64 * window + 71, [0] * 4)
        model.build()
    assert early.released[0][0] == 136
    assert late.released[0][0] == 202


def test_copy_groups():
    assert copy_group(0x030) == "estimate"
    assert copy_group(0x03C) == "estimate"
    assert copy_group(0x034) == "decision"
    assert copy_group(0x038) == "decision"
    for stage in range(4):
        assert copy_group(stage_address(stage, OFS_BUDGET_LO)) == "decision"
        assert copy_group(stage_address(stage, OFS_C1)) == "decision"
        assert copy_group(stage_address(stage, 0x2C)) == "decision"
        for k in range(3):
            assert copy_group(stage_address(stage, OFS_BIAS + 4 * k)) == "estimate"
        assert copy_group(stage_address(stage, 0x30)) is None
    assert copy_group(0x400) == "estimate"
    assert copy_group(ADDR_CTRL) is None
    decision = Params()
    estimate = Params()
    decision.c1 = [5] * 4
    estimate.c1 = [6] * 4
    estimate.bias = [[1, 2, 3]] * 4
    estimate.lead = 9
    merged = decision.combine(estimate)
    assert merged.c1 == [5] * 4 and merged.bias == [[1, 2, 3]] * 4 and merged.lead == 9


class SyntheticTrace:

    def __init__(self, windows):
        self.lines = ["test synthetic", "cap 7"]
        for name, width in (("est_rec_pulse", 192), ("est_rec_bias", 192), ("adm_dep_pulse", 192),
                            ("thm_bias_dep", 192), ("thm_model", 192), ("thm_h1", 192),
                            ("thm_h2", 192), ("thm_trim", 196), ("thm_pend", 192),
                            ("est_rec_kept", 192), ("adm_charge_bias", 192)):
            self.lines.append("width %s %d" % (name, width))
        self.windows = windows
        self.bias = {}
        self.states = {}
        self.pends = []
        self.logs = []
        self.deposits = []
        self.after = None

    @staticmethod
    def stages(values, each=48):
        return "%x" % sum((v & ((1 << each) - 1)) << (each * s) for s, v in enumerate(values))

    def add(self, text):
        self.lines.append(text)

    def write(self, time, address, data, error=0):
        self.add("apb %d %03x %08x f %d" % (time, address, data, error))

    def budget(self, time, value):
        for stage in range(4):
            self.write(time + 2 * stage, stage_address(stage, OFS_BUDGET_LO), value)
            self.write(time + 2 * stage + 1, stage_address(stage, OFS_BUDGET_HI), 0)

    def beat(self, time, data, last=0):
        self.add("beat %d %016x %d" % (time, data, last))

    def record(self, time, desc, tag, energy, bias, kept=None, reach=None):
        line = "rec %d %d %x %s %s" % (time, desc, tag, self.stages(energy), self.stages(bias))
        if kept is not None:
            line += " %s %d" % (self.stages(kept), reach)
        self.add(line)

    def charge(self, time, desc, bias):
        self.add("charge %d %d %s" % (time, desc, self.stages(bias)))

    def log(self, stamp, shot, tag, kind, mask=0, defers=0, cause=0):
        self.logs.append(stamp | shot << 48 | tag << 64 | kind << 80 | mask << 84 | cause << 88 |
                         defers << 96)

    def deposit(self, time, energy):
        # a layer that ended in time - 1, with no heat decay and no bias, so M sums the deposits
        self.add("dep %d %s" % (time, self.stages(energy)))
        self.deposits.append((time, list(energy)))

    def thermal_from_deposits(self):
        fixed = word.Thermal(True, True)
        changes = {}
        for time, energy in self.deposits:
            window = time // 64
            publish = 64 * window + 93
            changes[time + 1] = [a + b for a, b in zip(changes.get(time + 1, [0] * 4), energy)]
            changes[publish] = [a - b for a, b in zip(changes.get(publish, [0] * 4), energy)]
        pending = [0] * 4
        for time in sorted(changes):
            pending = [a + b for a, b in zip(pending, changes[time])]
            self.pends.append("pend %d %s" % (time, self.stages(pending)))
        for window in range(self.windows):
            energy = [0] * 4
            for time, value in self.deposits:
                if time // 64 == window:
                    energy = [a + b for a, b in zip(energy, value)]
            self.states[window] = fixed.update(energy, {}, Params())

    def text(self, done):
        if self.deposits and not self.states:
            self.thermal_from_deposits()
        lines = list(self.lines)
        for window in range(self.windows):
            bias = self.bias.get(window, [0] * 4)
            h1, h2, trim, model = self.states.get(window, ([0] * 4, [0] * 4, [0] * 4, [0] * 4))
            lines.append("tbias %d %s" % (64 * window + 71, self.stages(bias)))
            lines.append("pub %d %s %s %s %s" % (64 * window + 93, self.stages(model),
                                                self.stages(h1), self.stages(h2),
                                                self.stages(trim, 49)))
        lines += self.pends
        lines += ["log %032x" % entry for entry in self.logs]
        lines.append("done %d" % done)
        return "\n".join(lines) + "\n"

    def followed_by(self, reset, after):
        # this trace ends in a reset in cycle reset, and after starts from TIME 0 again
        self.reset = reset
        self.after = after

    def full_text(self, done):
        if self.after is None:
            return self.text(done)
        first = self.text(self.reset).replace("done %d\n" % self.reset, "reset %d\n" % self.reset)
        second = [line for line in self.after.text(done).split("\n")
                  if line.split()[:1] not in (["test"], ["cap"], ["width"])]
        return first + "\n".join(second)

    def check(self, done):
        path = os.path.join(os.environ.get("TMPDIR", "/tmp"), "mpc_synthetic_%d.txt" % os.getpid())
        with open(path, "w") as handle:
            handle.write(self.full_text(done))
        report = check_trace.Report()
        self.checkers = []
        for trace in load(path):
            checker = check_trace.Checker(trace, report)
            checker.run()
            self.checkers.append(checker)
        os.remove(path)
        return report


SHOT = 2 << 62
LAYER = 1 << 62


def decision_trace(second_kind="admit", done_irq=320):
    energy = 1 << 16
    bias = 0
    trace = SyntheticTrace(5)
    trace.budget(1, energy + bias - 1)
    trace.write(9, ADDR_COOLDOWN, 4)
    for stage in range(4):
        trace.write(11 + stage, COEF_BASE + 4 * 64 * stage, 1)
    trace.write(16, ADDR_CTRL, 3)
    trace.add("irq 20")
    trace.beat(21, SHOT | 1)
    trace.beat(22, LAYER | 1 << 16 | 10)
    trace.beat(23, 1 << 40 | 1 << 16, 1)
    trace.record(26, 0, 1, [energy] * 4, [bias] * 4)
    trace.log(31, 1, 1, 2, 0xF, 1)
    # budget raised while the second layer is open: its decision group is copied at once
    trace.budget(40, 2 * (energy + bias))
    trace.beat(50, LAYER | 2 << 16 | 10)
    trace.write(60, ADDR_CTRL, 3)
    trace.beat(300, 1 << 40 | 1 << 16, 1)
    trace.record(303, 1, 2, [energy] * 4, [bias] * 4)
    trace.add("irq %d" % done_irq)
    trace.add("admit 95 1")
    if second_kind == "admit":
        trace.add("admit 310 2")
    else:
        trace.log(310, 1, 2, 2, 0xF, 1)
    return trace


def test_checker_decision_group():
    assert decision_trace().check(400).total() == 0
    report = decision_trace("defer").check(400)
    assert list(report.counts) == ["admission exact"], report.counts
    report = decision_trace(done_irq=330).check(400)
    assert list(report.counts) == ["commit timing"], report.counts


def test_checker_pending_write():
    trace = decision_trace()
    trace.write(64, stage_address(0, OFS_BUDGET_HI), 0, error=1)
    assert trace.check(400).total() == 0
    trace = decision_trace()
    trace.write(64, stage_address(0, OFS_BUDGET_HI), 0)
    report = trace.check(400)
    assert "commit" in report.counts, report.counts
    trace = decision_trace()
    trace.write(340, stage_address(0, OFS_BUDGET_HI), 0, error=1)
    report = trace.check(400)
    assert "commit" in report.counts, report.counts


def bias_trace(awake):
    trace = SyntheticTrace(3)
    for stage in range(4):
        trace.write(1 + stage, stage_address(stage, OFS_BIAS), 256)
    trace.budget(5, 152)
    trace.write(14, ADDR_CTRL, 3)
    trace.add("irq 18")
    trace.add("option invariant 1")
    trace.beat(20, SHOT | 1)
    trace.beat(21, LAYER | 1 << 16 | 10)
    trace.beat(22, 1 << 16, 1)
    trace.record(25, 0, 1, [0] * 4, [152] * 4)
    trace.add("admit 30 1")
    trace.add("awake 0 %d 0 0" % awake)
    trace.bias[0] = [awake] * 4
    trace.states = {w: ([awake] * 4, [0] * 4, [0] * 4, [awake] * 4) for w in range(3)}
    trace.pends = ["pend 72 %s" % trace.stages([awake] * 4), "pend 93 0"]
    return trace


def test_checker_invariant():
    assert bias_trace(100).check(300).total() == 0
    report = bias_trace(200).check(300)
    assert sorted(report.counts) == ["budget invariant", "owed bias"], report.counts


def mixed_trace(swap_window=None):
    # a layer is open from 22 to 400, so the windows that close in between take the new C1 of
    # the commit requested in 100 with the old bias
    trace = SyntheticTrace(8)
    for stage in range(4):
        trace.write(1 + stage, stage_address(stage, OFS_BIAS), 256)
    trace.write(6, ADDR_CTRL, 3)
    trace.add("irq 10")
    trace.beat(21, SHOT | 1)
    trace.beat(22, LAYER | 1 << 16 | 10)
    for stage in range(4):
        trace.write(40 + stage, stage_address(stage, OFS_BIAS), 512)
        trace.write(50 + stage, stage_address(stage, OFS_C1), 1 << 31)
    trace.write(100, ADDR_CTRL, 3)
    trace.beat(400, 1 << 16, 1)
    trace.record(403, 0, 1, [0] * 4, [152] * 4)
    trace.add("irq 420")
    trace.add("admit 410 1")
    old = Params()
    old.bias = [[256, 0, 0]] * 4
    new = Params()
    new.bias = [[512, 0, 0]] * 4
    new.c1 = [1 << 31] * 4
    fixed = word.Thermal(True, True)
    for window in range(8):
        close = 64 * window + 63
        params = old if close < 100 else new.combine(old) if close < 419 else new
        if window == swap_window:
            params = old.combine(new)
        trace.add("awake %d 64 0 0" % window)
        bias = word.window_bias([64, 0, 0], params.bias)
        trace.bias[window] = bias
        trace.states[window] = fixed.update(bias, {}, params)
        trace.pends.append("pend %d %s" % (close + 9, trace.stages(bias)))
        trace.pends.append("pend %d 0" % (close + 30))
    return trace


def test_checker_mixed_groups():
    report = mixed_trace().check(600)
    assert report.total() == 0, report.failures
    report = mixed_trace(3).check(600)
    assert "thermal exact" in report.counts, report.counts


# one pulse of amplitude 256 and duration 1 on channel 0 has E = 2^16 with coefficient 1 and
# no shift
UNIT = 1 << 16


def pulse(offset=0, duration=1, amp=256, channel=0):
    return channel << 56 | amp << 32 | duration << 16 | offset


def header(tag, length):
    return LAYER | tag << 16 | length


def energy_setup(trace, coef=1, budget=None, defer_max=None, at=1):
    time = at
    if budget is not None:
        trace.budget(time, budget)
        time += 8
    if defer_max is not None:
        trace.write(time, 0x038, defer_max)
        time += 1
    for stage in range(4):
        trace.write(time + stage, COEF_BASE + 4 * 64 * stage, coef)
    trace.write(time + 4, ADDR_CTRL, 3)
    trace.add("irq %d" % (time + 8))


def beats(trace, items):
    for time, data, last in items:
        trace.beat(time, data, last)


def format_trace(record_dropped=False, pulses_of_first=1):
    trace = SyntheticTrace(2)
    energy_setup(trace)
    beats(trace, [
        (20, header(1, 10), 0),
        (21, pulse(), 0),
        (22, SHOT | 1, 0),
        (23, header(1, 10), 0),
        (24, pulse(0, 1), 0),
        (25, pulse(1, 20), 0),
        (26, header(2, 10), 1),
        (27, SHOT | 2, 0),
        (28, header(3, 0), 1),
        (29, SHOT | 3, 1),
        (30, header(9, 10), 1),
        (31, SHOT | 4, 0),
        (32, header(4, 10), 0),
        (33, pulse(1, 1), 1),
        (34, pulse(2, 1), 1),
        (35, SHOT | 5, 0),
        (36, header(5, 10), 0),
        (37, pulse(0, 1), 0),
        (38, SHOT | 6, 0),
        (39, header(6, 10), 1),
    ])
    trace.record(28, 0, 1, [pulses_of_first * UNIT] * 4, [0] * 4)
    if record_dropped:
        trace.record(29, 1, 2, [0] * 4, [0] * 4)
    trace.record(31, 1, 3, [0] * 4, [0] * 4)
    trace.record(36, 2, 4, [UNIT] * 4, [0] * 4)
    trace.record(41, 3, 5, [UNIT] * 4, [0] * 4)
    trace.record(43, 4, 6, [0] * 4, [0] * 4)
    trace.add("discard 30 1")
    trace.add("discard 33 2")
    trace.add("discard 43 8")
    trace.add("admit 45 4")
    trace.add("admit 50 10")
    trace.add("lifetime %s" % " ".join(["%x" % (3 * UNIT)] * 4))
    return trace


def test_checker_format_rules():
    trace = format_trace()
    assert trace.check(120).total() == 0, trace.check(120).failures
    states = [(l.tag, l.state, len(l.pulses)) for l in trace.checkers[0].trace.layers]
    assert states == [(1, "format", 1), (3, "format", 0), (4, "closed", 1), (5, "format", 1),
                      (6, "closed", 0)], states
    assert len(trace.checkers[0].trace.format_errors) == 5
    report = format_trace(record_dropped=True).check(120)
    assert "record" in report.counts, report.counts
    report = format_trace(pulses_of_first=2).check(120)
    assert "energy exact" in report.counts, report.counts


def flush_trace(flush=True, record_in_flush=False):
    # tag 1 runs through the flush, tag 2 is admitted behind it and flushed, and tag 4 fits only
    # once the energy that tag 2 owed has left O
    trace = SyntheticTrace(4)
    energy_setup(trace, budget=5 * UNIT)
    beats(trace, [
        (21, SHOT | 1, 0),
        (22, header(1, 50), 0),
        (23, pulse(), 1),
        (24, header(2, 10), 0),
        (25, pulse(amp=512), 1),
        (27, header(3, 10), 0),
        (29, pulse(), 0),
        (61, SHOT | 9, 0),
        (62, header(7, 10), 1),
        (70, SHOT | 2, 0),
        (71, header(4, 10), 0),
        (72, pulse(), 1),
    ])
    trace.record(26, 0, 1, [UNIT] * 4, [0] * 4)
    trace.record(28, 1, 2, [4 * UNIT] * 4, [0] * 4)
    if record_in_flush:
        trace.record(63, 2, 7, [0] * 4, [0] * 4)
    trace.record(64, 2, 3, [UNIT] * 4, [0] * 4)
    trace.record(75, 3, 4, [UNIT] * 4, [0] * 4)
    trace.add("admit 30 1")
    trace.add("admit 37 2")
    trace.add("start 40 0")
    trace.add("end 89 0")
    trace.deposit(90, [UNIT] * 4)
    trace.write(60, ADDR_CTRL, 5 if flush else 1)
    trace.add("discard 62 6")
    trace.add("admit 80 8")
    return trace


def test_checker_flush():
    trace = flush_trace()
    report = trace.check(300)
    assert report.total() == 0, report.failures
    layers = trace.checkers[0].trace.layers
    assert [(l.tag, l.state, l.fate) for l in layers] == [
        (1, "closed", None), (2, "closed", "flush"), (3, "flush", "flush"), (4, "closed", None)]
    # a flushed layer is freed once the running layer ahead has ended
    assert layers[1].free == (89, 89) and layers[2].free == (89, 89)
    report = flush_trace(flush=False).check(300)
    assert "decision" in report.counts, report.counts
    report = flush_trace(record_in_flush=True).check(300)
    assert "record" in report.counts, report.counts


def trip_trace(logged=True, drive=True, same_shot=True):
    # tag 1 is stopped by a trip and deposits its whole E, tag 2 of its shot is discarded with
    # its owed energy, and tag 3 fits only once that energy has left O
    trace = SyntheticTrace(4)
    trace.add("option drive 1")
    energy_setup(trace, budget=2 * UNIT)
    beats(trace, [(21, SHOT | 1, 0), (22, header(1, 50), 0), (23, pulse(), 1)])
    if same_shot:
        beats(trace, [(24, header(2, 10), 0), (25, pulse(), 1)])
    else:
        beats(trace, [(24, SHOT | 3, 0), (25, header(2, 10), 0), (26, pulse(), 1)])
    beats(trace, [
        (120, SHOT | 2, 0),
        (121, header(3, 10), 0),
        (122, pulse(), 1),
    ])
    trace.record(26, 0, 1, [UNIT] * 4, [0] * 4)
    trace.record(28, 1, 2, [UNIT] * 4, [0] * 4)
    trace.record(125, 2, 3, [UNIT] * 4, [0] * 4)
    trace.add("admit 30 1")
    trace.add("admit 37 2")
    trace.add("start 100 0")
    trace.add("end 110 0")
    trace.deposit(111, [UNIT] * 4)
    if drive:
        trace.add("drive 112 0")
        trace.add("drive 200 1")
    trace.log(110, 0, 0, 4)
    if logged:
        trace.log(111, 1, 1, 3, cause=2)
    if same_shot:
        trace.add("discard 111 2")
    trace.add("admit 130 4")
    return trace


def test_checker_trip():
    trace = trip_trace()
    report = trace.check(300)
    assert report.total() == 0, report.failures
    layers = trace.checkers[0].trace.layers
    assert layers[0].stopped and layers[1].fate == "trip" and layers[2].fate is None
    report = trip_trace(logged=False).check(300)
    assert list(report.counts) == ["trip"], report.counts
    report = trip_trace(drive=False).check(300)
    assert list(report.counts) == ["trip"], report.counts
    # tag 2 of another shot is not discarded and still owes its energy
    report = trip_trace(same_shot=False).check(300)
    assert sorted(report.counts) == ["admission against float", "admission exact"], report.counts


def budget_abort_trace(cut_pulses=3):
    # tag 1 is over the budget with DEFER_MAX 0, so its shot is aborted while tag 3 arrives; the
    # record of tag 3 tells which of the pulses in flight the intake wrote
    trace = SyntheticTrace(3)
    energy_setup(trace, budget=UNIT, defer_max=0)
    beats(trace, [
        (21, SHOT | 1, 0),
        (22, header(1, 10), 0),
        (23, pulse(amp=512), 1),
        (24, header(2, 10), 0),
        (25, pulse(), 1),
        (29, header(3, 20), 0),
        (30, pulse(0), 0),
        (31, pulse(1), 0),
        (33, pulse(2), 0),
        (34, pulse(3), 0),
        (35, pulse(4), 0),
        (36, pulse(5), 0),
        (45, pulse(6), 0),
        (46, pulse(7), 1),
        (47, header(9, 10), 1),
        (50, SHOT | 2, 0),
        (51, header(4, 10), 0),
        (52, pulse(), 1),
    ])
    trace.record(26, 0, 1, [4 * UNIT] * 4, [0] * 4)
    trace.record(28, 1, 2, [UNIT] * 4, [0] * 4)
    trace.record(44, 2, 3, [cut_pulses * UNIT] * 4, [0] * 4)
    trace.record(55, 3, 4, [UNIT] * 4, [0] * 4)
    trace.add("discard 32 3")
    trace.log(33, 1, 1, 3, 0xF, 0)
    trace.add("discard 46 4")
    trace.add("admit 60 8")
    return trace


def test_checker_budget_abort():
    trace = budget_abort_trace()
    report = trace.check(250)
    assert report.total() == 0, report.failures
    layers = trace.checkers[0].trace.layers
    assert [(l.tag, l.state, l.fate, len(l.pulses)) for l in layers] == [
        (1, "closed", "budget", 1), (2, "closed", "budget", 1), (3, "cut", "budget", 3),
        (4, "closed", None, 1)]
    # pulses accepted after the abort has reached the intake cannot be in the record
    report = budget_abort_trace(cut_pulses=8).check(250)
    assert "energy exact" in report.counts, report.counts


def enable_trace(late_beat):
    trace = SyntheticTrace(2)
    energy_setup(trace)
    trace.write(40, ADDR_CTRL, 0)
    beats(trace, [(21, SHOT | 1, 0), (41, header(1, 10), 0), (late_beat, pulse(), 1)])
    trace.write(60, ADDR_CTRL, 1)
    trace.record(late_beat + 3, 0, 1, [UNIT] * 4, [0] * 4)
    trace.add("admit %d 1" % (late_beat + 10))
    return trace


def test_checker_enable():
    assert enable_trace(61).check(120).total() == 0
    report = enable_trace(45).check(120)
    assert list(report.counts) == ["enable"], report.counts


def commit_layer_trace(first_coef=1):
    # a commit requested while tag 1 arrives reaches tag 2, not tag 1
    trace = SyntheticTrace(2)
    energy_setup(trace)
    beats(trace, [(21, SHOT | 1, 0), (22, header(1, 10), 0), (23, pulse(0), 0)])
    for stage in range(4):
        trace.write(30 + stage, COEF_BASE + 4 * 64 * stage, 2)
    trace.write(34, ADDR_CTRL, 3)
    beats(trace, [(40, pulse(1), 1), (60, header(2, 10), 0), (61, pulse(), 1)])
    trace.add("irq 50")
    trace.record(43, 0, 1, [2 * first_coef * UNIT] * 4, [0] * 4)
    trace.record(64, 1, 2, [2 * UNIT] * 4, [0] * 4)
    trace.add("admit 47 1")
    trace.add("admit 70 2")
    trace.add("lifetime %s" % " ".join(["%x" % (2 * (first_coef + 1) * UNIT)] * 4))
    return trace


def test_checker_commit_mid_layer():
    assert commit_layer_trace().check(120).total() == 0
    report = commit_layer_trace(first_coef=2).check(120)
    assert "energy exact" in report.counts and "lifetime exact" in report.counts, report.counts


def reset_trace(kept_coef=False):
    # the reset clears the coefficients and the commit pending at it, and TIME starts again
    trace = SyntheticTrace(3)
    energy_setup(trace)
    beats(trace, [(21, SHOT | 1, 0), (22, header(1, 10), 0), (23, pulse(), 1)])
    trace.record(26, 0, 1, [UNIT] * 4, [0] * 4)
    trace.add("admit 30 1")
    trace.write(150, ADDR_CTRL, 3)
    after = SyntheticTrace(2)
    beats(after, [(5, SHOT | 1, 0), (6, header(1, 10), 0), (7, pulse(), 1)])
    after.record(10, 0, 1, [UNIT if kept_coef else 0] * 4, [0] * 4)
    after.add("admit 14 1")
    after.add("lifetime %s" % " ".join(["0"] * 4))
    trace.followed_by(200, after)
    return trace


def test_checker_reset():
    trace = reset_trace()
    report = trace.check(100)
    assert report.total() == 0, report.failures
    assert [c.trace.cut for c in trace.checkers] == [True, False]
    assert len(trace.checkers[1].trace.layers) == 1
    report = reset_trace(kept_coef=True).check(100)
    assert sorted(report.counts) == ["energy exact", "rounding bound"], report.counts


def kept_trace(first_length=400, second_charge="kept", kept_error=0, reach_error=0):
    # tag 2 shares channels 0 and 1 with tag 1, which runs from cycle 40, and the budget holds
    # exactly E + G of tag 1 and E + GK of tag 2
    trace = SyntheticTrace(2)
    trace.add("option kept 1")
    for stage in range(4):
        trace.write(1 + stage, stage_address(stage, OFS_BIAS), 256)
    params = Params()
    params.coef = [[1] + [0] * 63 for _ in range(4)]
    params.bias = [[256, 0, 0]] * 4
    first = [(0, 256, 1), (1, 256, 1)]
    second = [(0, 256, 1), (1, 256, 1), (2, 256, 1)]
    first_energy = word.layer_energy(first, params.coef, params.shift)
    second_energy = word.layer_energy(second, params.coef, params.shift)
    first_bias = word.layer_bias([0, 1], first_length, 64, params.bias)
    second_bias = word.layer_bias([0, 1, 2], 30, 64, params.bias)
    previous = ([0, 1], first_length)
    second_kept = word.layer_kept([0, 1, 2], 30, 64, params.bias, previous)
    reach = word.layer_reach([0, 1, 2], 64, previous)
    budget = [first_energy[s] + first_bias[s] + second_energy[s] + second_kept[s] for s in range(4)]
    energy_setup(trace, budget=budget[0], at=5)
    beats(trace, [
        (21, SHOT | 1, 0),
        (22, header(1, first_length), 0),
        (23, pulse(0), 0),
        (24, pulse(1, channel=1), 1),
        (45, header(2, 30), 0),
        (46, pulse(0), 0),
        (47, pulse(1, channel=1), 0),
        (48, pulse(2, channel=2), 1),
    ])
    trace.record(28, 0, 1, first_energy, first_bias, first_bias,
                 word.layer_reach([0, 1], 64, None))
    trace.add("admit 32 1")
    trace.charge(31, 0, first_bias)
    trace.add("start 40 0")
    trace.record(52, 1, 2, second_energy, second_bias,
                 [v + kept_error for v in second_kept], reach + reach_error)
    trace.add("admit 58 2")
    trace.charge(57, 1, second_kept if second_charge == "kept" else second_bias)
    return trace, second_bias, second_kept


def test_checker_kept_charge():
    trace, full, kept = kept_trace()
    assert kept[0] < full[0]
    report = trace.check(120)
    assert report.total() == 0, report.failures
    assert trace.checkers[0].charges_kept == 1
    # G where the rule asks for GK, and over the budget with it
    trace, _, _ = kept_trace(second_charge="full")
    report = trace.check(120)
    assert sorted(report.counts) == ["admission against float", "admission exact",
                                     "charge rule"], report.counts
    # tag 1 ends 85 cycles after the evaluation, short of the reach of 152, so G is due
    trace, full, kept = kept_trace(first_length=100)
    assert kept[0] < full[0]
    report = trace.check(120)
    assert "charge rule" in report.counts, report.counts
    # the rule is read in cycle 52, six before the admit bit, where tag 1 has L - 12 cycles
    # left against the reach of 152
    report = kept_trace(first_length=164)[0].check(120)
    assert report.total() == 0, report.failures
    report = kept_trace(first_length=164, second_charge="full")[0].check(120)
    assert "charge rule" in report.counts, report.counts
    report = kept_trace(first_length=163)[0].check(120)
    assert "charge rule" in report.counts, report.counts
    report = kept_trace(kept_error=1)[0].check(120)
    assert list(report.counts) == ["kept exact"], report.counts
    report = kept_trace(reach_error=-1)[0].check(120)
    assert list(report.counts) == ["reach exact"], report.counts


def test_checker_reevaluation_publish():
    # a publish in the cycles by which the defer entry trails the deferral may have come first,
    # so the re-evaluation may wait for the next one
    params = Params()
    params.cooldown = 16
    checker = check_trace.Checker.__new__(check_trace.Checker)
    checker.report = check_trace.Report()
    checker.reeval_worst = None
    checker.publish_time = {1: 157, 2: 221}
    checker.decision_params = lambda first, last=None: [params]
    checker.trace = type("Bare", (), {"cut": False})()
    layer = type("Layer", (), {})()
    layer.evaluations = [(158, "defer", 1, 1), (228, "admit", 0, None)]
    checker.check_reevaluation(layer, 1, "layer")
    assert checker.report.total() == 0 and checker.reeval_worst == 7, checker.report.failures
    layer.evaluations = [(150, "defer", 1, 1), (228, "admit", 0, None)]
    checker.check_reevaluation(layer, 1, "layer")
    assert "cooldown" in checker.report.counts


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print("PASS " + name)
        except AssertionError as error:
            failed += 1
            print("FAIL %s %s" % (name, error))
    print("%d passed, %d failed" % (len(tests) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
