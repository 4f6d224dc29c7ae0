#!/usr/bin/env python3
import argparse
import bisect
import itertools
import math
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mpc_float_model as real  # noqa: E402
import mpc_word_model as word  # noqa: E402
from mpc_registers import ADDR_CTRL, CTRL_COMMIT, RegisterFile, copy_group  # noqa: E402
from mpc_trace import (ABORT_REACH, LOG_KIND_ADMIT, LOG_KIND_DEFER, LOG_REACH,  # noqa: E402
                       CAUSE_BUDGET, load)

FULL = word.FULL_SCALE
TOLERANCE = FULL / 2.0**16
NEAR_TIE = 2.0**-12
DECISION_COPY = 8
ESTIMATE_COPY = 24
DONE_DELAY = 2
FIRST_DECISION = 32
BIAS_PHASE = 7
PUBLISH_PHASE = 29
BIAS_LATENCY = 2
EVAL_WINDOW = 16
LOG_DELAY = 2
# the interface names no bound for a re-evaluation, so the first-decision bound and one commit
# copy are taken as the limit after it becomes due
REEVAL_SLACK = FIRST_DECISION + DECISION_COPY
HOLD_DELAY = 8
RELEASE_DELAY = 10
FREE_SLACK = 2
# charge rule timing, from the first cycle of the admitting evaluation
ADMIT_DELAY = 6
CHARGE_DELAY = 5
# discard bit of a layer whose charge lost its admit to the discard
CHARGE_REACH = 8
STAGES = range(word.NUM_STAGES)


class Report:

    def __init__(self, shown=12):
        self.shown = shown
        self.failures = {}
        self.counts = {}
        self.prefix = ""

    def fail(self, category, text):
        self.counts[category] = self.counts.get(category, 0) + 1
        kept = self.failures.setdefault(category, [])
        if len(kept) < self.shown:
            kept.append(self.prefix + text)

    def total(self):
        return sum(self.counts.values())

    def print(self):
        for category, kept in self.failures.items():
            print("FAIL %s: %d" % (category, self.counts[category]))
            for text in kept:
                print("  " + text)


class Deviation:

    def __init__(self):
        self.worst = 0.0
        self.where = ""
        self.count = 0

    def add(self, seen, expected, where, report, category):
        distance = abs(float(seen) - float(expected))
        self.count += 1
        if distance > self.worst:
            self.worst = distance
            self.where = where
        if distance > TOLERANCE:
            report.fail(category, "%s: %d against %.1f, off by %.3g of full scale" %
                        (where, seen, expected, distance / FULL))

    def text(self):
        return "%.1f LSB (%.3g of full scale) over %d values%s" % (
            self.worst, self.worst / FULL, self.count, ", at " + self.where if self.where else "")


class Commit:

    def __init__(self, request, irq, decision, estimate):
        self.request = request
        self.irq = irq
        self.decision = decision
        self.estimate = estimate
        if irq is None:
            self.ranges = {"decision": (-1, -1), "estimate": (-1, -1)}
        else:
            # first cycle in which each group may be active, and the cycle by which it is
            done = max(irq - 1, request + 1)
            self.ranges = {"decision": (request + 1, min(request + DECISION_COPY + 1, done)),
                           "estimate": (request + 1, done)}


class Timeline:

    def __init__(self):
        self.changes = {}

    def add(self, time, delta):
        held = self.changes.get(time)
        self.changes[time] = list(delta) if held is None else [a + b for a, b in zip(held, delta)]

    def freeze(self, zero):
        self.times = sorted(self.changes)
        self.values = []
        running = list(zero)
        for time in self.times:
            running = [a + b for a, b in zip(running, self.changes[time])]
            self.values.append(running)
        self.zero = list(zero)

    def at(self, time):
        position = bisect.bisect_right(self.times, time) - 1
        return self.values[position] if position >= 0 else self.zero


class Owed:

    def __init__(self, zero, bias_delay, free_slack):
        self.zero = list(zero)
        self.bias_delay = bias_delay
        self.free_slack = free_slack
        self.admits = []
        self.leaves = []
        self.takes = []
        self.frees = {}

    def admit(self, time, key, energy, bias):
        self.admits.append((time, key, list(energy), list(bias)))

    def leave(self, time, key):
        self.leaves.append((time, key))

    def free(self, key, time):
        self.frees[key] = time

    def take(self, time, amount):
        self.takes.append((time, list(amount)))

    def counts_after(self, bias_time, free_time):
        return bias_time > free_time + self.free_slack

    def build(self):
        line = Timeline()
        self.dry = []
        self.released = []
        events = [(time, 0, item) for time, *item in self.admits]
        events += [(time, 1, key) for time, key in self.leaves]
        events += [(time + self.bias_delay, 2, (time, amount)) for time, amount in self.takes]
        events.sort(key=lambda item: (item[0], item[1]))
        energy_owed = {}
        queue = []
        for time, kind, item in events:
            if kind == 0:
                key, energy, bias = item
                energy_owed[key] = energy
                queue.append([key, list(bias), self.frees.get(key), 0])
                line.add(time, [energy[s] + bias[s] for s in STAGES])
            elif kind == 1:
                if item in energy_owed:
                    line.add(time, [-v for v in energy_owed.pop(item)])
            else:
                bias_time, amount = item
                left = list(amount)
                for entry in queue:
                    if not any(left):
                        break
                    for s in STAGES:
                        taken = min(entry[1][s], left[s])
                        entry[1][s] -= taken
                        left[s] -= taken
                line.add(time, [left[s] - amount[s] for s in STAGES])
                if any(v > 0 for v in left):
                    self.dry.append((bias_time, left))
                for entry in queue:
                    if entry[2] is not None and self.counts_after(bias_time, entry[2]):
                        entry[3] += 1
                while queue and queue[0][3] >= 2:
                    key, rest, _, _ = queue.pop(0)
                    self.released.append((time, key, rest))
                    line.add(time, [-v for v in rest])
        line.freeze(self.zero)
        self.queue = queue
        self.line = line
        return line


class Checker:

    def __init__(self, trace, report):
        self.trace = trace
        self.report = report
        self.dev_energy = Deviation()
        self.dev_bias = Deviation()
        self.dev_kept = Deviation()
        self.dev_lifetime = Deviation()
        self.dev_h1 = Deviation()
        self.dev_h2 = Deviation()
        self.dev_model = Deviation()
        self.ambiguous = []
        self.near_ties = []
        self.decisions = 0
        self.windows = 0
        self.resyncs = 0
        self.commit_ambiguous = []
        self.invariant_span = None
        self.reeval_worst = None
        self.untimed = []
        self.kept_rule = False
        self.charges_kept = 0

    # parameters

    def build_commits(self):
        t = self.trace
        registers = RegisterFile(t.section2, t.trim)
        reset = registers.params()
        self.commits = [Commit(-1, None, reset, reset)]
        events = [(time, 0, (addr, data, strobe, error))
                  for time, addr, data, strobe, error in t.writes]
        events += [(irq - 1.5, 1, irq) for irq in t.irqs]
        events.sort(key=lambda item: (item[0], item[1]))
        pending = None
        for time, kind, item in events:
            if kind == 1:
                if pending is not None:
                    self.commits.append(Commit(pending, item, snapshot, snapshot))
                    pending = None
                continue
            addr, data, strobe, error = item
            group = copy_group(addr)
            if group is not None:
                # a shadow write is refused while a commit is pending; within two cycles of the
                # COMMIT_DONE interrupt either outcome is taken from the port
                done = next((irq for irq in t.irqs if pending is not None and irq > pending), None)
                near = any(abs(time - irq) <= 2 for irq in t.irqs)
                refused = pending is not None and not (done is not None and time > done - 3)
                if not near and bool(error) != refused:
                    self.report.fail("commit", "shadow write of 0x%03x in cycle %d %s" %
                                     (addr, time, "accepted while a commit is pending"
                                      if refused else "refused with no commit pending"))
                if error:
                    continue
            registers.write(addr, data, strobe)
            commit = (addr & 0xFFC) == ADDR_CTRL and strobe & 1 and data & CTRL_COMMIT
            if commit and pending is None:
                pending = time
                snapshot = registers.params()
        if pending is not None and not t.cut:
            self.report.fail("commit", "commit requested in cycle %d never completed" % pending)

    def check_commit_timing(self):
        for commit in self.commits[1:]:
            base = commit.request
            for layer in self.trace.layers:
                if layer.header_time <= commit.request < self.close_time(layer):
                    base = self.close_time(layer)
            limit = max(commit.request + DECISION_COPY, base + ESTIMATE_COPY) + DONE_DELAY
            if commit.irq > limit:
                self.report.fail("commit timing", "commit requested in cycle %d done in cycle %d, "
                                 "expected by cycle %d (%s)" %
                                 (commit.request, commit.irq, limit,
                                  "open layer's last beat in cycle %d" % base
                                  if base != commit.request else "no layer open"))

    def close_time(self, layer):
        # a layer cut by an abort closes when the abort reaches the intake
        if layer.state == "cut":
            return min(layer.close_time, layer.fate_time + ABORT_REACH + LOG_REACH)
        return layer.close_time if layer.close_time is not None else self.trace.done

    def estimate_at(self, header_time):
        # the intake holds a header until the estimate group of an earlier request is copied
        index = 0
        for k, commit in enumerate(self.commits):
            if commit.request < header_time:
                index = k
        return index, self.commits[index].estimate

    def options(self, group, time):
        found = [0]
        for k in range(1, len(self.commits)):
            first, last = self.commits[k].ranges[group]
            if last <= time:
                found = [k]
            elif first <= time:
                found.append(k)
        return found

    def options_between(self, group, first, last):
        found = set(self.options(group, first)) | set(self.options(group, last))
        for k in range(1, len(self.commits)):
            low, high = self.commits[k].ranges[group]
            if low <= last and high >= first:
                found.add(k)
        return sorted(found)

    def decision_params(self, time, upto=None):
        keys = self.options("decision", time) if upto is None else \
            self.options_between("decision", time, upto)
        return [self.commits[k].decision for k in keys]

    def thermal_candidates(self, close):
        keys = {}
        for time in (close - 2, close, close + 2):
            for kd in self.options("decision", time):
                for ke in self.options("estimate", time):
                    params = self.commits[kd].decision.combine(self.commits[ke].estimate)
                    keys.setdefault(params.thermal_key(), ("%d/%d" % (kd, ke), params))
        return list(keys.values())

    # estimator

    def check_layers(self):
        t = self.trace
        for layer in t.layers:
            params = layer.params
            pulses = [(c, a, d) for c, a, d, _ in layer.pulses]
            layer.pulse_energy = [[word.pulse_energy(a, d, params.coef[s][c], params.shift[s])
                                   for s in STAGES] for c, a, d in pulses]
            layer.energy = [0] * 4
            for energy in layer.pulse_energy:
                layer.energy = [word.saturate(a + b) for a, b in zip(layer.energy, energy)]
            layer.bias = word.layer_bias(layer.channels(), layer.length, params.lead, params.bias)
            previous = None
            if layer.index > 0:
                earlier = t.layers[layer.index - 1]
                previous = (earlier.channels(), earlier.length)
            layer.kept = word.layer_kept(layer.channels(), layer.length, params.lead, params.bias,
                                         previous)
            layer.reach = word.layer_reach(layer.channels(), params.lead, previous)
            layer.charged = layer.bias
            layer.charge_kept = False
            layer.energy_real = real.layer_energy(pulses, params.coef, params.shift)
            layer.bias_real = real.layer_bias(layer.channels(), layer.length, params.lead,
                                              params.bias)
            layer.kept_real = real.layer_kept(layer.channels(), layer.length, params.lead,
                                              params.bias, previous)
            if layer.record is None:
                closed = self.close_time(layer)
                if not t.cut or (layer.close_time is not None and closed + 64 < t.done):
                    self.report.fail("record", "no record for %s" % layer.name())
                continue
            if layer.state == "open":
                continue
            energy, bias = layer.record
            for s in STAGES:
                where = "%s stage %d" % (layer.name(), s)
                if energy[s] != layer.energy[s]:
                    self.report.fail("energy exact", "%s: E %d, expected %d (%s, %d pulses)" %
                                     (where, energy[s], layer.energy[s], layer.state,
                                      len(layer.pulses)))
                self.dev_energy.add(energy[s], layer.energy_real[s], "E of " + where,
                                    self.report, "energy against float")
                if bias[s] != layer.bias[s]:
                    self.report.fail("bias exact", "%s: G %d, expected %d" %
                                     (where, bias[s], layer.bias[s]))
                self.dev_bias.add(bias[s], layer.bias_real[s], "G of " + where, self.report,
                                  "bias against float")
            if layer.record_kept is None:
                if self.kept_rule:
                    self.report.fail("record", "record of %s without GK" % layer.name())
                continue
            kept, reach = layer.record_kept
            if reach != layer.reach:
                self.report.fail("reach exact", "%s: reach %d, expected %d" %
                                 (layer.name(), reach, layer.reach))
            for s in STAGES:
                where = "%s stage %d" % (layer.name(), s)
                if kept[s] != layer.kept[s]:
                    self.report.fail("kept exact", "%s: GK %d, expected %d" %
                                     (where, kept[s], layer.kept[s]))
                self.dev_kept.add(kept[s], layer.kept_real[s], "GK of " + where, self.report,
                                  "kept against float")
        if t.record_next < len(t.records):
            time, desc, tag = t.records[t.record_next][:3]
            self.report.fail("record", "%d records match no layer, the first of tag %d in cycle "
                             "%d" % (len(t.records) - t.record_next, tag, time))

        if t.lifetime is not None:
            total = [0] * 4
            total_real = np.zeros(4)
            for layer in t.layers:
                for energy in layer.pulse_energy:
                    total = [word.saturate(a + b) for a, b in zip(total, energy)]
                total_real += layer.energy_real
            for s in STAGES:
                if t.lifetime[s] != total[s]:
                    self.report.fail("lifetime exact", "LIFETIME[%d] %d, expected %d" %
                                     (s, t.lifetime[s], total[s]))
                self.dev_lifetime.add(t.lifetime[s], min(total_real[s], FULL),
                                      "LIFETIME[%d]" % s, self.report, "lifetime against float")

    # rounding of the accumulated layer energy

    def rounding(self):
        count = 0
        error_sum = Fraction(0)
        worst = Fraction(0)
        tie_count = 0
        tie_sum = Fraction(0)
        for layer in self.trace.layers:
            if layer.record is None or layer.state == "open" or not layer.pulses:
                continue
            params = layer.params
            for s in STAGES:
                shift = params.shift[s]
                products = [word.pulse_product(a, d, params.coef[s][c])
                            for c, a, d, _ in layer.pulses]
                exact = Fraction(sum(products), 1 << shift)
                if exact + len(products) >= FULL:
                    continue
                error = layer.record[0][s] - exact
                size = len(products)
                count += size
                error_sum += error
                worst = max(worst, abs(error) / size)
                if abs(error) * 2 > size:
                    self.report.fail("rounding bound", "%s stage %d: error %.2f LSB over %d pulses" %
                                     (layer.name(), s, float(error), size))
                half = 1 << (shift - 1) if shift else 0
                if shift and all(p % (1 << shift) == half for p in products):
                    tie_count += size
                    tie_sum += error
        self.round_pulses = count
        self.round_mean = float(error_sum / count) if count else 0.0
        self.round_worst = float(worst)
        self.tie_pulses = tie_count
        self.tie_mean = float(tie_sum / tie_count) if tie_count else 0.0
        if self.trace.options.get("rounding") and count:
            limit = 5.0 * math.sqrt(1.0 / 12.0) / math.sqrt(count)
            if abs(self.round_mean) > limit:
                self.report.fail("rounding bias", "mean error %.5f LSB per pulse over %d pulses, "
                                 "limit %.5f" % (self.round_mean, count, limit))
            if tie_count:
                limit = 5.0 * 0.5 / math.sqrt(tie_count)
                if abs(self.tie_mean) > limit:
                    self.report.fail("rounding bias", "mean error %.5f LSB per tie over %d ties, "
                                     "limit %.5f" % (self.tie_mean, tie_count, limit))
            else:
                self.report.fail("rounding bias", "no tie layer in the trace")

    # playback events and deposits

    def map_events(self):
        t = self.trace
        self.end_at = {layer.end: layer for layer in t.layers if layer.end is not None}
        self.deposit_list = []
        for time, value in t.deposits:
            layer = self.end_at.get(time - 1)
            if layer is None:
                self.report.fail("deposit", "deposit in cycle %d does not follow a layer end" % time)
                continue
            layer.deposit_time = time
            self.deposit_list.append(layer)
            if value != layer.energy:
                self.report.fail("deposit", "%s deposits %s, expected %s" %
                                 (layer.name(), value, layer.energy))
        for layer in t.layers:
            if layer.end is not None and layer.deposit_time is None and layer.end + 1 < t.done:
                self.report.fail("deposit", "%s ended in cycle %d without a deposit" %
                                 (layer.name(), layer.end))

    # thermal model

    def check_thermal(self):
        t = self.trace
        published = {}
        for entry in t.publishes:
            time = entry[0]
            window = time // 64 - 1
            if time % 64 != PUBLISH_PHASE:
                self.report.fail("publish timing", "publish in cycle %d (window cycle %d), "
                                 "expected window cycle %d" % (time, time % 64, PUBLISH_PHASE))
            published[window] = entry
        observed_bias = {}
        for time, value in t.biases:
            window = time // 64 - 1
            if time % 64 != BIAS_PHASE:
                self.report.fail("bias timing", "bias_w in cycle %d (window cycle %d), expected "
                                 "window cycle %d" % (time, time % 64, BIAS_PHASE))
            observed_bias[window] = (time, value)

        deposit_int = {}
        deposit_real = {}
        for layer in self.deposit_list:
            window = layer.deposit_time // 64
            held = deposit_int.get(window, [0] * 4)
            deposit_int[window] = [held[s] + layer.energy[s] for s in STAGES]
            held = deposit_real.get(window, np.zeros(4))
            deposit_real[window] = held + layer.energy_real
        samples = {}
        for time, stage, code in t.samples:
            samples.setdefault(time // 64, {})[stage] = code

        self.model_int = {}
        self.model_real = {}
        self.bias_int = {}
        self.bias_real = {}
        self.publish_time = {}
        fixed = word.Thermal(t.section2, t.trim)
        floating = real.Thermal(t.section2, t.trim)
        # a bias_w that entered D before a reset belongs to a window that was never published
        last = max(list(published) + list(observed_bias), default=-1)
        for window in range(last + 1):
            close = 64 * window + 63
            awake = t.awake.get(window, [0, 0, 0])
            pulses = deposit_int.get(window, [0] * 4)
            seen = published.get(window)
            options = []
            before = fixed.copy_state()
            for k, params in self.thermal_candidates(close):
                bias = word.window_bias(awake, params.bias)
                deposit = [word.saturate(pulses[s] + bias[s]) for s in STAGES]
                fixed.set_state(before)
                state = fixed.update(deposit, samples.get(window, {}), params)
                options.append((k, bias, state, params))
            chosen = options[-1]
            if seen is not None:
                for option in options:
                    if self.state_matches(option[2], seen):
                        chosen = option
                        break
            if len(options) > 1:
                self.commit_ambiguous.append("window %d takes the parameters of commits %s "
                                             "(decision/estimate)" % (window, chosen[0]))
            k, bias, state, params = chosen
            fixed.set_state(state)
            self.bias_int[window] = bias
            self.bias_real[window] = real.window_bias(awake, params.bias)
            deposit = deposit_real.get(window, np.zeros(4)) + self.bias_real[window]
            self.model_real[window] = floating.update(np.minimum(deposit, FULL),
                                                      samples.get(window, {}), params)
            self.windows += 1

            if window in observed_bias:
                time, value = observed_bias[window]
                if value != bias:
                    self.report.fail("bias_w exact", "window %d: bias_w %s, expected %s "
                                     "(awake %s)" % (window, value, bias, awake))
            elif seen is not None:
                self.report.fail("bias_w exact", "window %d published without bias_w" % window)

            if seen is None:
                self.model_int[window] = state
                continue
            self.publish_time[window] = seen[0]
            _, model, h1, h2, trim = seen
            if not self.state_matches(state, seen):
                self.report.fail("thermal exact", "window %d: M %s H1 %s H2 %s trim %s, expected "
                                 "M %s H1 %s H2 %s trim %s" % (window, model, h1, h2, trim, state[3],
                                                               state[0], state[1], state[2]))
                fixed.set_state((h1, h2, trim, model))
                self.resyncs += 1
            self.model_int[window] = fixed.copy_state()
            h1f, h2f, _, modelf = self.model_real[window]
            for s in STAGES:
                where = "window %d stage %d" % (window, s)
                self.dev_h1.add(h1[s], h1f[s], "H1 " + where, self.report, "H1 against float")
                self.dev_h2.add(h2[s], h2f[s], "H2 " + where, self.report, "H2 against float")
                self.dev_model.add(model[s], modelf[s], "M " + where, self.report,
                                   "M against float")

    @staticmethod
    def state_matches(state, seen):
        _, model, h1, h2, trim = seen
        return (list(state[0]) == list(h1) and list(state[1]) == list(h2)
                and list(state[2]) == list(trim) and list(state[3]) == list(model))

    # pending deposits, model and owed energy against time

    def build_timelines(self):
        t = self.trace
        pending = Timeline()
        pending_real = Timeline()
        never = t.done + 1 if t.done is not None else 1 << 62
        for layer in self.deposit_list:
            window = layer.deposit_time // 64
            leave = self.publish_time.get(window, never)
            pending.add(layer.deposit_time + 1, layer.energy)
            pending.add(leave, [-v for v in layer.energy])
            pending_real.add(layer.deposit_time + 1, list(layer.energy_real))
            pending_real.add(leave, list(-layer.energy_real))
        self.bias_time = {}
        for time, _ in t.biases:
            self.bias_time[time // 64 - 1] = time
        for window, time in self.bias_time.items():
            if window not in self.bias_int:
                continue
            leave = self.publish_time.get(window, never)
            pending.add(time + 1, self.bias_int[window])
            pending.add(leave, [-v for v in self.bias_int[window]])
            pending_real.add(time + 1, list(self.bias_real[window]))
            pending_real.add(leave, list(-self.bias_real[window]))
        pending.freeze([0] * 4)
        pending_real.freeze([0.0] * 4)
        self.pending = pending
        self.pending_real = pending_real

        observed = Timeline()
        previous = [0] * 4
        for time, value in t.pends:
            observed.add(time, [a - b for a, b in zip(value, previous)])
            previous = value
        observed.freeze([0] * 4)
        self.pend_seen = observed
        for time in sorted(set(pending.times) | set(observed.times)):
            if t.done is not None and time > t.done:
                break
            expected = [min(v, FULL) for v in pending.at(time)]
            if observed.at(time) != expected:
                self.report.fail("pending exact", "cycle %d: D %s, expected %s" %
                                 (time, observed.at(time), expected))

        model = Timeline()
        model_real = Timeline()
        previous = [0] * 4
        previous_real = [0.0] * 4
        for window, time in sorted(self.publish_time.items(), key=lambda item: item[1]):
            value = list(self.model_int[window][3])
            model.add(time, [a - b for a, b in zip(value, previous)])
            previous = value
            value_real = list(self.model_real[window][3])
            model_real.add(time, [a - b for a, b in zip(value_real, previous_real)])
            previous_real = value_real
        model.freeze([0] * 4)
        model_real.freeze([0.0] * 4)
        self.model = model
        self.model_line_real = model_real

        # the earliest and the latest the owed energy can leave, taken as bounds
        self.owed = self.owed_model(False, False).line
        late = self.owed_model(False, True)
        self.owed_late = late.line
        self.owed_dry = late.dry
        self.owed_real = self.owed_model(True, False).line
        self.owed_real_late = self.owed_model(True, True).line

    def owed_model(self, floating, late):
        t = self.trace
        if late:
            model = Owed([0.0] * 4 if floating else [0] * 4, BIAS_LATENCY + 1, FREE_SLACK)
        else:
            model = Owed([0.0] * 4 if floating else [0] * 4, 1, -FREE_SLACK - 1)
        for layer in t.layers:
            if layer.admit_time is None and layer.charge_lost is not None:
                time, value, value_real = layer.charge_lost
                model.admit(time + 1, layer.index, [0.0] * 4 if floating else [0] * 4,
                            value_real if floating else value)
                if layer.free is not None:
                    model.free(layer.index, layer.free[1] if late else layer.free[0])
                continue
            if layer.admit_time is None:
                continue
            model.admit(layer.admit_time, layer.index,
                        layer.energy_real if floating else layer.energy,
                        layer.charged_real if floating else layer.charged)
            if layer.deposit_time is not None:
                model.leave(layer.deposit_time + 1, layer.index)
            elif layer.start is None and layer.discard_range is not None:
                # the discard bit shows the cycle after the discard, and E leaves within ten
                # cycles of it
                first, last = layer.discard_range
                model.leave(last + RELEASE_DELAY if late else first - 1, layer.index)
            if layer.free is not None:
                model.free(layer.index, layer.free[1] if late else layer.free[0])
        for window, time in sorted(self.bias_time.items()):
            if window in self.bias_int:
                model.take(time, self.bias_real[window] if floating else self.bias_int[window])
        model.build()
        return model

    def check_invariant(self):
        t = self.trace
        if not t.options.get("invariant"):
            return
        admitted = [l.admit_time for l in t.layers if l.admit_time is not None]
        if not admitted:
            self.report.fail("budget invariant", "no layer admitted")
            return
        first = min(admitted)
        model = Timeline()
        previous = [0] * 4
        for entry in t.publishes:
            model.add(entry[0], [a - b for a, b in zip(entry[1], previous)])
            previous = entry[1]
        model.freeze([0] * 4)
        changes = set(model.times) | set(self.pend_seen.times) | set(self.owed.times) | {first}
        for commit in self.commits[1:]:
            changes |= set(commit.ranges["decision"])
        self.invariant_span = (first, t.done, 0)
        for time in sorted(changes):
            if time < first or time > t.done:
                continue
            self.invariant_span = (first, t.done, self.invariant_span[2] + 1)
            budget = [max(p.budget[s] for p in self.decision_params(time)) for s in STAGES]
            total = [model.at(time)[s] + self.pend_seen.at(time)[s] + self.owed.at(time)[s]
                     for s in STAGES]
            over = [s for s in STAGES if total[s] > budget[s]]
            if over:
                self.report.fail("budget invariant", "cycle %d: M + D + O %s over BUDGET %s on "
                                 "stages %s" % (time, total, budget, over))
        for time, left in self.owed_dry:
            self.report.fail("owed bias", "bias_w of cycle %d exceeds the owed bias by %s" %
                             (time, left))

    # admission

    def collect_log(self):
        t = self.trace
        self.last_stamp = -1
        for entry in t.entries():
            self.last_stamp = max(self.last_stamp, entry.stamp)
            if entry.kind == LOG_KIND_DEFER or entry.is_abort(CAUSE_BUDGET):
                layer = t.find_layer(entry.shot, entry.tag, entry.stamp)
                if layer is None:
                    self.report.fail("log", "entry of kind %d for unknown shot %d tag %d" %
                                     (entry.kind, entry.shot, entry.tag))
                    continue
                layer.evaluations.append((entry.stamp, "defer" if entry.kind == LOG_KIND_DEFER
                                          else "abort", entry.mask, entry.defers))
            elif entry.kind == LOG_KIND_ADMIT:
                layer = t.find_layer(entry.shot, entry.tag, entry.stamp)
                if layer is None or layer.admit_time is None:
                    self.report.fail("log", "admit entry for shot %d tag %d without an admit bit" %
                                     (entry.shot, entry.tag))
                elif not layer.admit_time - LOG_DELAY - 2 <= entry.stamp <= \
                        layer.admit_time + LOG_DELAY:
                    self.report.fail("log", "admit entry of %s stamped %d, admit bit in cycle %d" %
                                     (layer.name(), entry.stamp, layer.admit_time))

    def project(self, layer, time, floating, late=False, kept=False):
        if floating:
            owed = self.owed_real_late if late else self.owed_real
            parts = (self.model_line_real.at(time), self.pending_real.at(time), owed.at(time),
                     layer.energy_real, layer.kept_real if kept else layer.bias_real)
        else:
            owed = self.owed_late if late else self.owed
            parts = (self.model.at(time), [min(v, FULL) for v in self.pending.at(time)],
                     owed.at(time), layer.energy, layer.kept if kept else layer.bias)
        return [sum(part[s] for part in parts) for s in STAGES]

    # charge rule

    def charge_options(self, layer, cycle):
        # GK (True) or G (False) as the rule reads the previous layer in one cycle. A discard
        # of that layer between its cause and its bit allows both, because the trace does not
        # show when admission takes it.
        if not self.kept_rule or layer.index == 0:
            return {False}
        earlier = self.trace.layers[layer.index - 1]
        if earlier.admit_time is None or earlier.admit_time > cycle:
            return {False}
        if earlier.discard_time is not None and earlier.discard_time <= cycle:
            return {False}
        if earlier.start is None or earlier.start > cycle:
            keeps = True
        elif earlier.end is not None and earlier.end < cycle:
            keeps = False
        else:
            keeps = earlier.start + earlier.length - cycle >= layer.reach
        if earlier.discard_range is not None and earlier.discard_range[0] <= cycle:
            return {keeps, False}
        return {keeps}

    def sample_options(self, layer, sample, admit=False):
        # The rule is read in the cycle before M, D and O are taken, and an admit is held to
        # the charge it made or to the rule in its first cycle.
        if admit and layer.charge_seen is not None:
            return {layer.charge_kept}
        if admit:
            return self.charge_options(layer, layer.admit_time - ADMIT_DELAY)
        return self.charge_options(layer, sample - 1)

    def evaluation_windows(self):
        # cycles in which each evaluation can have taken M, D and O
        ahead_settled = -1
        for layer in self.trace.layers:
            layer.evaluations.sort(key=lambda item: item[0])
            layer.windows = []
            last_eval = -1
            for time, kind, _, _ in layer.evaluations:
                logged = kind != "admit"
                upper = time if logged else time - 1
                lower = max(time - EVAL_WINDOW - (LOG_DELAY if logged else 0),
                            layer.record_time if layer.record_time is not None else -1,
                            ahead_settled + 1, last_eval + 1)
                layer.windows.append((lower, upper))
                last_eval = time
            settled = layer.settled()
            if settled is not None:
                ahead_settled = max(ahead_settled, settled)

    def check_charge_rule(self, layer, time, value, how):
        first = time - CHARGE_DELAY
        options = self.charge_options(layer, first)
        if value == layer.kept and True in options:
            return True
        if value != layer.bias or False not in options:
            self.report.fail("charge rule", "%s %s charged %s in cycle %d, G %s, GK %s, the "
                             "rule allows %s in cycle %d" %
                             (layer.name(), how, value, time, layer.bias, layer.kept,
                              " or ".join("GK" if o else "G" for o in sorted(options)), first))
            return value == layer.kept
        return False

    def check_charges(self):
        t = self.trace
        matched = set()
        for layer in t.layers:
            layer.charge_seen = None
            layer.charge_lost = None
            if layer.admit_time is None:
                continue
            due = layer.admit_time - ADMIT_DELAY + CHARGE_DELAY
            found = next((k for k, (time, desc, _) in enumerate(t.charges)
                          if k not in matched and desc == layer.desc and time == due), None)
            if found is None:
                if self.kept_rule:
                    self.report.fail("charge", "no charge for %s in cycle %d, admitted in cycle %d"
                                     % (layer.name(), due, layer.admit_time))
                if self.charge_options(layer, layer.admit_time - ADMIT_DELAY) == {True}:
                    layer.charged = layer.kept
                    layer.charge_kept = True
            else:
                matched.add(found)
                time, _, value = t.charges[found]
                layer.charge_seen = time
                layer.charge_kept = self.check_charge_rule(layer, time, value, "admitted")
                layer.charged = value
            if layer.charge_kept and layer.kept != layer.bias:
                self.charges_kept += 1
            layer.charged_real = layer.kept_real if layer.charge_kept else layer.bias_real

        # a discard that wins over the admit in its cycle still leaves the charge in OB
        for k, (time, desc, value) in enumerate(t.charges):
            if k in matched or (t.cut and time + CHARGE_REACH >= t.done):
                continue
            layer = next((l for l in t.layers if l.desc == desc and l.admit_time is None and
                          l.discard_time is not None and
                          abs(l.discard_time - time) <= CHARGE_REACH), None)
            if layer is None:
                self.report.fail("charge", "charge on descriptor %d in cycle %d with no admit or "
                                 "discard bit" % (desc, time))
                continue
            kept = self.check_charge_rule(layer, time, value, "discarded")
            layer.charge_lost = (time, value, layer.kept_real if kept else layer.bias_real)

    def check_admission(self):
        t = self.trace
        # the latest cycle by which every layer ahead was admitted or discarded, and the
        # discards of admitted layers, which release owed energy
        self.ahead_settled = []
        latest = -1
        for layer in t.layers:
            self.ahead_settled.append(latest)
            settled = layer.settled()
            latest = None if latest is None or settled is None else max(latest, settled)
        self.releases = [l.discard_range for l in t.layers
                         if l.discard_range is not None and l.admit_time is not None]
        ahead_settled = -1
        for layer in t.layers:
            defers = 0
            for number, (time, kind, mask, defer_field) in enumerate(layer.evaluations):
                self.decisions += 1
                logged = kind != "admit"
                lower, upper = layer.windows[number]
                where = "%s evaluation %d (%s in cycle %d)" % (layer.name(), number, kind, time)
                if layer.record_time is None or lower > upper:
                    self.report.fail("admission order", "%s: no sample cycle fits (record %s, "
                                     "layers ahead settled %d)" % (where, layer.record_time,
                                                                   ahead_settled))
                    continue
                outcomes = {}
                outcomes_real = {}
                closest = None
                for sample, late in itertools.product(range(lower, upper + 1), (False, True)):
                    for kept in self.sample_options(layer, sample, kind == "admit"):
                        exact = self.project(layer, sample, False, late, kept)
                        approx = self.project(layer, sample, True, late, kept)
                        for params in self.decision_params(sample):
                            budget = params.budget
                            over = sum(1 << s for s in STAGES if exact[s] > budget[s])
                            outcomes.setdefault((over == 0, over), []).append(sample)
                            fits = all(approx[s] <= budget[s] for s in STAGES)
                            outcomes_real.setdefault(fits, []).append(sample)
                            room = real.margin(approx, budget)
                            if closest is None or abs(room) < abs(closest[0]):
                                closest = (room, sample, exact, budget)
                seen = (kind == "admit", mask)
                if kind == "admit" or not t.log_present:
                    matches = [key for key in outcomes if key[0] == seen[0]]
                else:
                    matches = [key for key in outcomes if key == seen]
                if not matches:
                    room, sample, exact, budget = closest
                    self.report.fail("admission exact", "%s: expected %s, P %s, budget %s, "
                                     "sampled cycles %d to %d" %
                                     (where, self.describe(outcomes), exact, budget, lower, upper))
                elif len(outcomes) > 1:
                    self.ambiguous.append("%s: outcome depends on the sample cycle %s" %
                                          (where, self.describe(outcomes)))
                if seen[0] not in outcomes_real:
                    room = closest[0]
                    if abs(room) < NEAR_TIE:
                        self.near_ties.append("%s: float margin %.3g" % (where, room))
                    else:
                        self.report.fail("admission against float", "%s: float margin %.3g" %
                                         (where, room))

                if kind == "defer":
                    defers += 1
                    if defer_field is not None and defer_field != defers:
                        self.report.fail("defer count", "%s: log says %d deferrals, expected %d" %
                                         (where, defer_field, defers))
                if kind == "abort" and defer_field is not None and defer_field != defers:
                    self.report.fail("defer count", "%s: abort after %d deferrals, log says %d" %
                                     (where, defers, defer_field))
                if number > 0:
                    self.check_reevaluation(layer, number, where)
                else:
                    self.check_first_decision(layer, time - (LOG_DELAY if logged else 0), where)
                if kind in ("abort", "defer"):
                    limits = [p.defer_max for p in self.decision_params(lower, upper)]
                    if kind == "defer" and defers > max(limits):
                        self.report.fail("defer count", "%s: deferral %d with DEFER_MAX %d" %
                                         (where, defers, max(limits)))
                    limit = min(limits)
                    if kind == "abort" and defers < limit:
                        self.report.fail("defer count", "%s: abort after %d deferrals, DEFER_MAX "
                                         "%d" % (where, defers, limit))
            settled = layer.settled()
            if settled is not None:
                ahead_settled = max(ahead_settled, settled)

    def check_first_decision(self, layer, time, where):
        t = self.trace
        if not layer.complete or (t.cut and time >= self.last_stamp):
            return
        settled = self.ahead_settled[layer.index]
        if settled is None:
            return
        base = max(layer.last_time, settled)
        limit = base + FIRST_DECISION
        if any(base - HOLD_DELAY <= last and first <= time for first, last in self.releases):
            limit += HOLD_DELAY
        if any(c.ranges["decision"][0] - 1 <= time and c.ranges["decision"][1] >= base
               for c in self.commits[1:]):
            limit += DECISION_COPY
        if time <= limit:
            return
        if not t.log_present and self.could_defer(layer, max(layer.record_time, settled + 1),
                                                   limit):
            # a deferral shows only in the log, so this may be a later evaluation
            self.untimed.append("%s: decision bit %d cycles after cycle %d, bound %d" %
                                (where, time - base, base, limit - base))
            return
        self.report.fail("decision timing", "%s: first decision %d cycles after the last beat "
                         "or the layers ahead were settled (cycle %d)" % (where, time - base, base))

    def could_defer(self, layer, first, last):
        for sample, late in itertools.product(range(first, last + 1), (False, True)):
            for kept in self.charge_options(layer, sample - 1):
                projected = self.project(layer, sample, False, late, kept)
                for params in self.decision_params(sample):
                    if any(projected[s] > params.budget[s] for s in STAGES):
                        return True
        return False

    def check_reevaluation(self, layer, number, where):
        earlier = layer.evaluations[number - 1][0]
        time = layer.evaluations[number][0]
        if self.trace.cut and time >= self.last_stamp:
            return
        cooldowns = [p.cooldown for p in self.decision_params(earlier - EVAL_WINDOW, earlier)]
        cooldown = min(cooldowns)
        if time - earlier < cooldown - LOG_DELAY:
            self.report.fail("cooldown", "%s: %d cycles after the deferral, COOLDOWN %d" %
                             (where, time - earlier, cooldown))
        cooldown = max(cooldowns)
        publishes = sorted(self.publish_time.values())
        after = [p for p in publishes if p > earlier - LOG_DELAY]
        if not after or after[0] > time:
            self.report.fail("cooldown", "%s: no publish since the deferral in cycle %d" %
                             (where, earlier))
            return
        # a publish in the cycles by which the entry can trail the deferral may have come first
        surely_after = [p for p in after if p > earlier and p <= time]
        due = max(surely_after[0] if surely_after else after[0], earlier + cooldown)
        self.reeval_worst = max(self.reeval_worst or 0, time - due)
        if due + REEVAL_SLACK < time:
            self.report.fail("cooldown", "%s: re-evaluated %d cycles after it became due" %
                             (where, time - due))

    @staticmethod
    def describe(outcomes):
        names = []
        for (fits, over), samples in sorted(outcomes.items()):
            names.append("%s at %d..%d" % ("admit" if fits else "over 0x%x" % over, min(samples),
                                             max(samples)))
        return ", ".join(names)

    def run(self):
        t = self.trace
        if t.done is None:
            self.report.fail("trace", "trace has no closing line")
            t.done = max([b[0] for b in t.beats] + [0]) + 1
        self.build_commits()
        self.kept_rule = bool(t.options.get("kept"))
        t.build(self.estimate_at)
        for category, text in t.problems:
            self.report.fail(category, text)
        self.check_commit_timing()
        self.check_layers()
        self.rounding()
        self.map_events()
        self.check_thermal()
        self.collect_log()
        self.evaluation_windows()
        self.check_charges()
        self.build_timelines()
        self.check_admission()
        self.check_invariant()

    def summary(self):
        t = self.trace
        if t.epoch:
            print("after reset %d:" % t.epoch)
        print("trace %s: %d layers, %d records, %d windows, %d decisions, %d commits, cap 0x%x%s" %
              (t.name, len(t.layers), len(t.records), self.windows, self.decisions,
               len(self.commits) - 1, t.cap, ", cut by a reset in cycle %d" % t.done
               if t.cut else ""))
        fates = {}
        for layer in t.layers:
            key = layer.fate or ("played" if layer.start is not None else layer.state)
            fates[key] = fates.get(key, 0) + 1
        print("layers: %s; %d format errors, %d flushes, %d shot aborts, %d stopped, %d cut" %
              (", ".join("%d %s" % (n, k) for k, n in sorted(fates.items())),
               len(t.format_errors), len(t.flushes), len(t.aborts),
               sum(1 for l in t.layers if l.stopped),
               sum(1 for l in t.layers if l.state == "cut")))
        print("E against float: " + self.dev_energy.text())
        print("G against float: " + self.dev_bias.text())
        if self.kept_rule:
            print("GK against float: " + self.dev_kept.text())
            print("admissions charged GK below G: %d" % self.charges_kept)
        print("LIFETIME against float: " + self.dev_lifetime.text())
        print("H1 against float: " + self.dev_h1.text())
        print("H2 against float: " + self.dev_h2.text())
        print("M against float: " + self.dev_model.text())
        print("tolerance: %.1f LSB (2^-16 of full scale)" % TOLERANCE)
        print("rounding: %d pulse energies, mean %.5f LSB and worst %.4f LSB per pulse, %d ties "
              "with mean %.5f" % (self.round_pulses, self.round_mean, self.round_worst,
                                  self.tie_pulses, self.tie_mean))
        if self.invariant_span:
            print("M + D + O within BUDGET from cycle %d to %d (%d changes)" % self.invariant_span)
        if self.reeval_worst is not None:
            print("re-evaluations: at most %d cycles after due" % self.reeval_worst)
        if not t.log_present:
            print("first decisions past the bound, not verifiable without the log: %d" %
                  len(self.untimed))
            for text in self.untimed[:20]:
                print("  " + text)
        if self.resyncs:
            print("thermal state taken from the publish after %d mismatches" % self.resyncs)
        for text in self.commit_ambiguous:
            print("commit near a window close: " + text)
        print("decisions near a tie (float margin under 2^-12): %d" % len(self.near_ties))
        for text in self.near_ties:
            print("  " + text)
        print("decisions whose outcome depends on the sample cycle: %d" % len(self.ambiguous))
        for text in self.ambiguous[:20]:
            print("  " + text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    args = parser.parse_args()
    report = Report()
    for trace in load(args.trace):
        report.prefix = "after reset %d: " % trace.epoch if trace.epoch else ""
        checker = Checker(trace, report)
        checker.run()
        checker.summary()
    report.print()
    if report.total():
        print("check_trace: FAILED with %d errors" % report.total())
        return 1
    print("check_trace: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
