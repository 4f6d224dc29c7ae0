import mpc_word_model as word
from mpc_registers import ADDR_CTRL, CTRL_FLUSH

KIND_PULSE = 0
KIND_LAYER = 1
KIND_SHOT = 2
MAX_PULSES = 256
LANES = 4

LOG_KIND_ADMIT = 1
LOG_KIND_DEFER = 2
LOG_KIND_ABORT = 3
LOG_KIND_TRIP = 4
CAUSE_BUDGET = 0
CAUSE_FORMAT = 1
CAUSE_TRIP = 2
CAUSE_FLUSH = 3

# cycles after an abort in which the intake may still take beats of the aborted shot
ABORT_REACH = 8
# a budget abort entry is stamped up to four cycles after its decision
LOG_REACH = 4
# a trip abort entry against the end of the layer it stopped
TRIP_LOG_REACH = 6
# a stop against the fall of gen_drive_en
TRIP_REACH = 4

HEADER_LINES = ("test", "option", "cap", "width")


def split_stages(value, width, signed=False):
    each = width // word.NUM_STAGES
    parts = [(value >> (each * s)) & ((1 << each) - 1) for s in range(word.NUM_STAGES)]
    if signed:
        parts = [word.to_signed(part, each) for part in parts]
    return parts


def mask_bits(mask):
    return [bit for bit in range(8) if mask >> bit & 1]


class LogEntry:

    def __init__(self, value):
        self.value = value
        self.stamp = value & ((1 << 48) - 1)
        self.shot = (value >> 48) & 0xFFFF
        self.tag = (value >> 64) & 0xFFFF
        self.kind = (value >> 80) & 0xF
        self.mask = (value >> 84) & 0xF
        self.cause = (value >> 88) & 0xF
        self.defers = (value >> 96) & 0xFF

    def is_abort(self, cause):
        return self.kind == LOG_KIND_ABORT and self.cause == cause


class Layer:

    def __init__(self, index, shot_id, shot_seq, tag, length, header_time):
        self.index = index
        self.desc = index % 8
        self.shot_id = shot_id
        self.shot_seq = shot_seq
        self.tag = tag
        self.length = length
        self.header_time = header_time
        self.last_time = header_time
        self.pulses = []
        self.state = "open"
        self.close_time = None
        self.fate = None
        self.fate_time = None
        self.stopped = False
        self.commit = 0
        self.params = None
        self.record = None
        self.record_kept = None
        self.record_time = None
        self.start = None
        self.end = None
        self.deposit_time = None
        self.admit_time = None
        self.discard_time = None
        self.discard_range = None
        self.free = None
        self.evaluations = []

    @property
    def complete(self):
        return self.state == "closed"

    @property
    def plays(self):
        return self.complete and self.fate is None

    def channels(self):
        return [p[0] for p in self.pulses]

    def settled(self):
        times = [t for t in (self.admit_time, self.discard_time) if t is not None]
        if self.discard_range is not None:
            times.append(self.discard_range[0])
        return min(times) if times else None

    def name(self):
        return "shot %d tag %d (layer %d, descriptor %d)" % (self.shot_id, self.tag, self.index,
                                                             self.desc)


# one stretch of a trace between two resets
class Trace:

    def __init__(self, header):
        self.name = "?"
        self.options = {}
        self.cap = 0x7
        self.widths = {}
        self.beats = []
        self.writes = []
        self.irqs = []
        self.records = []
        self.charges = []
        self.starts = []
        self.ends = []
        self.deposits = []
        self.admits = []
        self.discards = []
        self.biases = []
        self.publishes = []
        self.pends = []
        self.samples = []
        self.awake = {}
        self.logs = []
        self.drives = []
        self.lifetime = None
        self.done = None
        self.cut = False
        self.epoch = 0
        self.layers = []
        self.named = {}
        self.named_size = -1
        self.problems = []
        self.format_errors = []
        self.aborts = []
        self.flushes = []
        self.handlers = {
            "test": self.read_test,
            "option": self.read_option,
            "cap": self.read_cap,
            "width": self.read_width,
            "beat": self.read_beat,
            "apb": self.read_apb,
            "irq": self.read_irq,
            "rec": self.read_record,
            "charge": self.read_charge,
            "start": self.read_start,
            "end": self.read_end,
            "dep": self.read_deposit,
            "admit": self.read_admit,
            "discard": self.read_discard,
            "tbias": self.read_bias,
            "pub": self.read_publish,
            "pend": self.read_pend,
            "therm": self.read_sample,
            "awake": self.read_awake,
            "log": self.read_log,
            "drive": self.read_drive,
            "lifetime": self.read_lifetime,
            "done": self.read_done,
        }
        for fields in header:
            self.read(fields)

    def read(self, fields):
        if fields and fields[0] in self.handlers:
            self.handlers[fields[0]](fields[1:])

    @property
    def section2(self):
        return bool(self.cap & 1)

    @property
    def trim(self):
        return bool(self.cap & 2)

    @property
    def log_present(self):
        return bool(self.cap & 4)

    def stages(self, name, text, signed=False):
        return split_stages(int(text, 16), self.widths[name], signed)

    def read_test(self, f):
        self.name = f[0]

    def read_option(self, f):
        self.options[f[0]] = int(f[1])

    def read_cap(self, f):
        self.cap = int(f[0], 16)

    def read_width(self, f):
        self.widths[f[0]] = int(f[1])

    def read_beat(self, f):
        self.beats.append((int(f[0]), int(f[1], 16), int(f[2])))

    def read_apb(self, f):
        error = int(f[4]) if len(f) > 4 else 0
        self.writes.append((int(f[0]), int(f[1], 16), int(f[2], 16), int(f[3], 16), error))

    def read_irq(self, f):
        self.irqs.append(int(f[0]))

    # the kept estimate and the reach follow in builds that charge by the rule
    def read_record(self, f):
        kept = None
        if len(f) > 6:
            kept = (self.stages("est_rec_kept", f[5]), int(f[6]))
        self.records.append((int(f[0]), int(f[1]), int(f[2], 16),
                             self.stages("est_rec_pulse", f[3]), self.stages("est_rec_bias", f[4]),
                             kept))

    def read_charge(self, f):
        self.charges.append((int(f[0]), int(f[1]), self.stages("adm_charge_bias", f[2])))

    def read_start(self, f):
        self.starts.append((int(f[0]), int(f[1])))

    def read_end(self, f):
        self.ends.append((int(f[0]), int(f[1])))

    def read_deposit(self, f):
        self.deposits.append((int(f[0]), self.stages("adm_dep_pulse", f[1])))

    def read_admit(self, f):
        self.admits.append((int(f[0]), int(f[1], 16)))

    def read_discard(self, f):
        self.discards.append((int(f[0]), int(f[1], 16)))

    def read_bias(self, f):
        self.biases.append((int(f[0]), self.stages("thm_bias_dep", f[1])))

    def read_publish(self, f):
        self.publishes.append((int(f[0]), self.stages("thm_model", f[1]), self.stages("thm_h1", f[2]),
                               self.stages("thm_h2", f[3]), self.stages("thm_trim", f[4], True)))

    def read_pend(self, f):
        self.pends.append((int(f[0]), self.stages("thm_pend", f[1])))

    def read_sample(self, f):
        self.samples.append((int(f[0]), int(f[1]), int(f[2], 16)))

    def read_awake(self, f):
        self.awake[int(f[0])] = [int(f[1]), int(f[2]), int(f[3])]

    def read_log(self, f):
        self.logs.append(int(f[0], 16))

    def read_drive(self, f):
        self.drives.append((int(f[0]), int(f[1])))

    def read_lifetime(self, f):
        self.lifetime = [int(x, 16) for x in f]

    def read_done(self, f):
        self.done = int(f[0])

    def entries(self):
        return [LogEntry(value) for value in self.logs]

    def problem(self, category, text):
        self.problems.append((category, text))

    # the intake and the fates of its layers, replayed in cycle order

    # estimate_at(cycle) gives the commit and estimate group that a header accepted then takes
    def build(self, estimate_at):
        self.estimate_at = estimate_at
        self.layers = []
        self.format_errors = []
        self.aborts = []
        self.in_shot = False
        self.open = None
        self.dropping = False
        self.shot_id = 0
        self.shot_seq = 0
        self.flush_time = None
        self.aborted = {}
        self.abort_pending = False
        self.abort_deadline = -1
        self.record_next = 0
        self.desc_layer = [None] * 8
        self.last_offset = 0
        self.offset_count = 0
        self.channel_end = [0] * 64
        entries = self.entries()
        self.trip_entries = [e for e in entries if e.is_abort(CAUSE_TRIP)]
        self.flushes = sorted(time + 1 for time, addr, data, strobe, error in self.writes
                              if (addr & 0xFFC) == ADDR_CTRL and strobe & 1 and data & CTRL_FLUSH
                              and not error)

        # starts, ends, decision bits, logged budget aborts, flushes, budget aborts in the cycle
        # before their discard bits, then beats
        events = [(time, 0, desc) for time, desc in self.starts]
        events += [(time, 1, desc) for time, desc in self.ends]
        events += [(time, 2, mask) for time, mask in self.admits]
        events += [(time, 3, mask) for time, mask in self.discards]
        events += [(e.stamp - LOG_REACH, 4, e) for e in entries if e.is_abort(CAUSE_BUDGET)]
        events += [(time, 5, None) for time in self.flushes]
        events += [(time - 1, 6, mask) for time, mask in self.discards]
        events += [(time, 7, (data, last)) for time, data, last in self.beats]
        events.sort(key=lambda item: (item[0], item[1]))
        for time, kind, item in events:
            if kind == 0:
                self.replay_start(time, item)
            elif kind == 1:
                self.replay_end(time, item)
            elif kind == 2:
                for desc in mask_bits(item):
                    self.replay_admit(time, desc)
            elif kind == 3:
                held = [self.desc_layer[d] for d in mask_bits(item) if self.desc_layer[d]]
                for layer in sorted(held, key=lambda l: l.index):
                    self.replay_discard(time, layer)
            elif kind == 4:
                self.replay_logged_abort(item)
            elif kind == 5:
                self.flush(time)
            elif kind == 6:
                held = [self.desc_layer[d] for d in mask_bits(item) if self.desc_layer[d]]
                for layer in sorted(held, key=lambda l: l.index):
                    self.replay_budget_abort(time, layer)
            else:
                self.accept(time, *item)
        if self.abort_pending:
            self.intake_abort(self.abort_deadline)
        self.settle_discards()
        self.check_enable()
        self.check_trips()

    def check_enable(self):
        # CTRL.ENABLE acts from the second cycle after the write that clears it
        enabled = True
        off = None
        spans = []
        for time, addr, data, strobe, error in self.writes:
            if (addr & 0xFFC) != ADDR_CTRL or not strobe & 1 or bool(data & 1) == enabled:
                continue
            enabled = bool(data & 1)
            if enabled:
                spans.append((off + 2, time))
            else:
                off = time
        if not enabled:
            spans.append((off + 2, self.done if self.done is not None else 1 << 62))
        for first, last in spans:
            taken = [time for time, _, _ in self.beats if first <= time <= last]
            if taken:
                self.problem("enable", "beat accepted in cycle %d with ENABLE clear since cycle %d"
                             % (taken[0], first - 2))

    def check_trips(self):
        for fall, level in self.drives:
            if level:
                continue
            for layer in self.layers:
                if layer.start is not None and layer.start <= fall and \
                        (layer.end is None or layer.end > fall):
                    self.problem("trip", "%s runs through the trip in cycle %d" %
                                 (layer.name(), fall))

    def set_fate(self, layer, fate, time):
        if layer.fate is None:
            layer.fate = fate
            layer.fate_time = time

    def close(self, state, time):
        layer = self.open
        layer.state = state
        layer.close_time = time
        if state == "format":
            self.set_fate(layer, "format", time)
        self.open = None

    def open_layer(self, data, time):
        layer = Layer(len(self.layers), self.shot_id, self.shot_seq, (data >> 16) & 0xFFFF,
                      data & 0xFFFF, time)
        layer.commit, layer.params = self.estimate_at(time)
        if self.record_next < len(self.records):
            # every layer that takes a descriptor owns the next record
            rec_time, desc, tag, energy, bias, kept = self.records[self.record_next]
            if tag != layer.tag or rec_time < time:
                self.problem("record", "record of tag %d in cycle %d, expected %s opened in "
                             "cycle %d" % (tag, rec_time, layer.name(), time))
            elif desc != layer.desc:
                self.problem("record", "record of %s on descriptor %d" % (layer.name(), desc))
            layer.record = (energy, bias)
            layer.record_kept = kept
            layer.record_time = rec_time
            self.record_next += 1
        self.layers.append(layer)
        self.desc_layer[layer.desc] = layer
        self.open = layer
        self.last_offset = 0
        self.offset_count = 0
        self.channel_end = [0] * 64
        if self.shot_seq in self.aborted:
            self.set_fate(layer, self.aborted[self.shot_seq], time)

    def start_shot(self, data):
        self.in_shot = True
        self.shot_id = data & 0xFFFF
        self.shot_seq += 1
        self.dropping = False
        self.abort_pending = False

    def intake_abort(self, time):
        if self.open is not None:
            self.close("cut", time)
        self.dropping = True
        self.abort_pending = False

    def taken_after_abort(self, data, time):
        # judged by the records: a pulse was written while the cut layer's record is not yet
        # reached, and a header took a descriptor when its record follows
        kind = data >> 62
        if self.open is not None and kind == KIND_PULSE:
            layer = self.open
            if layer.record is None:
                return True
            if layer.record_time <= time:
                return False
            params = layer.params
            pulses = [(c, a, d) for c, a, d, _ in layer.pulses]
            return word.layer_energy(pulses, params.coef, params.shift) != layer.record[0]
        if self.open is None and kind == KIND_LAYER and self.in_shot:
            if self.record_next >= len(self.records):
                return False
            rec_time, _, tag = self.records[self.record_next][:3]
            return tag == (data >> 16) & 0xFFFF and rec_time >= time
        return True

    @staticmethod
    def good_shot(data, last):
        return (data >> 16) & ((1 << 46) - 1) == 0 and not last

    def accept(self, time, data, last):
        kind = data >> 62
        if time == self.flush_time:
            return
        if self.abort_pending and time > self.abort_deadline:
            self.intake_abort(self.abort_deadline)
        racing = self.abort_pending
        if racing and not self.taken_after_abort(data, time):
            self.intake_abort(time)
        if self.dropping:
            if kind == KIND_SHOT and self.good_shot(data, last):
                self.start_shot(data)
            return

        error = False
        layer_error = False
        error_tag = 0
        close = None
        opens = False
        new_shot = False
        if self.open is not None:
            layer = self.open
            channel = (data >> 56) & 0x3F
            amp = (data >> 32) & 0xFFFF
            duration = (data >> 16) & 0xFFFF
            offset = data & 0xFFFF
            if kind != KIND_PULSE:
                error = True
            else:
                count = len(layer.pulses)
                error = (count >= MAX_PULSES
                         or (count and offset < self.last_offset)
                         or (count and offset == self.last_offset and self.offset_count >= LANES)
                         or duration == 0 or offset + duration > layer.length
                         or offset < self.channel_end[channel])
            if error:
                layer_error = True
                error_tag = layer.tag
                close = "format"
                new_shot = kind == KIND_SHOT and self.good_shot(data, last)
            else:
                if layer.pulses and offset == self.last_offset:
                    self.offset_count += 1
                else:
                    self.offset_count = 1
                self.last_offset = offset
                self.channel_end[channel] = offset + duration
                layer.pulses.append((channel, amp, duration, offset))
                layer.last_time = time
                if last:
                    close = "closed"
        elif kind == KIND_SHOT:
            new_shot = self.good_shot(data, last)
            error = not new_shot
        elif kind == KIND_LAYER:
            if not self.in_shot:
                error = True
            else:
                opens = True
                if (data >> 32) & 0x3FFFFFFF or data & 0xFFFF == 0:
                    error = True
                    layer_error = True
                    error_tag = (data >> 16) & 0xFFFF
                    close = "format"
                elif last:
                    close = "closed"
        else:
            error = True

        if opens:
            self.open_layer(data, time)
        if error:
            self.format_errors.append((time, self.shot_id, error_tag, layer_error, racing))
        if close:
            self.close(close, time)
        if new_shot:
            self.start_shot(data)
        elif error:
            self.dropping = True

    def flush(self, time):
        if self.open is not None:
            self.close("flush", time)
        for layer in self.layers:
            if layer.start is None:
                self.set_fate(layer, "flush", time)
        self.dropping = True
        self.abort_pending = False
        self.flush_time = time

    def abort_shot(self, layer, cause, time, reach=ABORT_REACH):
        seq = layer.shot_seq
        self.aborts.append((time, cause, layer))
        self.aborted[seq] = cause
        for later in self.layers[layer.index:]:
            if later.shot_seq == seq and (cause == "budget" or later is not layer):
                self.set_fate(later, cause, time)
        if self.in_shot and self.shot_seq == seq and not self.dropping:
            self.abort_pending = True
            self.abort_deadline = time + reach

    def replay_start(self, time, desc):
        layer = self.desc_layer[desc]
        if layer is None or layer.start is not None:
            self.problem("playback", "start of descriptor %d in cycle %d with no layer waiting" %
                         (desc, time))
            return
        layer.start = time
        if not layer.plays:
            self.problem("playback", "%s started in cycle %d, discarded (%s, %s)" %
                         (layer.name(), time, layer.state, layer.fate))
        elif layer.admit_time is None or layer.admit_time > time:
            self.problem("playback", "%s started in cycle %d before its admit bit" %
                         (layer.name(), time))

    def replay_end(self, time, desc):
        layer = self.desc_layer[desc]
        if layer is None or layer.start is None or layer.end is not None:
            self.problem("playback", "end of descriptor %d in cycle %d with no running layer" %
                         (desc, time))
            return
        layer.end = time
        natural = layer.start + layer.length - 1
        logged = any(e.shot == layer.shot_id and e.tag == layer.tag and
                     time - 1 <= e.stamp <= time + TRIP_LOG_REACH for e in self.trip_entries)
        if time > natural:
            self.problem("playback", "%s ends in cycle %d, expected %d" %
                         (layer.name(), time, natural))
        elif time < natural or logged:
            layer.stopped = True
            if time < natural and self.log_present and not logged and not self.cut:
                self.problem("trip", "%s stopped in cycle %d without a trip abort entry" %
                             (layer.name(), time))
            if self.options.get("drive") and not any(
                    time <= fall <= time + TRIP_REACH for fall, level in self.drives if level == 0):
                self.problem("trip", "%s stopped in cycle %d without a trip" %
                             (layer.name(), time))
            self.abort_shot(layer, "trip", time)

    def replay_admit(self, time, desc):
        layer = self.desc_layer[desc]
        if layer is None or layer.admit_time is not None:
            if layer is None or layer.end is None:
                self.problem("decision", "admit bit of descriptor %d in cycle %d with no layer" %
                             (desc, time))
            return
        layer.admit_time = time
        layer.evaluations.append((time, "admit", 0, None))
        if not layer.plays:
            self.problem("decision", "%s admitted in cycle %d, discarded (%s, %s)" %
                         (layer.name(), time, layer.state, layer.fate))
        elif layer.record_time is None or layer.record_time >= time:
            self.problem("decision", "%s admitted in cycle %d before its record" %
                         (layer.name(), time))

    def replay_discard(self, time, layer):
        # a descriptor that is free or already retired keeps its old bit
        if layer.end is not None or layer.discard_time is not None:
            return
        layer.discard_time = time
        if layer.fate is not None:
            return
        if layer.state == "open":
            self.problem("decision", "%s discarded in cycle %d while arriving, with no cause" %
                         (layer.name(), time))
        elif layer.admit_time is not None:
            self.problem("decision", "admitted %s discarded in cycle %d without a flush or trip" %
                         (layer.name(), time))
        else:
            self.abort_shot(layer, "budget", time)

    def replay_budget_abort(self, time, layer):
        # a discard bit shows the cycle after its decision, and the intake can drop beats from
        # the decision cycle on, so a bit that only a budget abort explains is dated one earlier
        if layer.fate is None and layer.complete and layer.admit_time is None and \
                layer.end is None and layer.discard_time is None:
            self.abort_shot(layer, "budget", time)

    def replay_logged_abort(self, entry):
        layer = self.find_layer(entry.shot, entry.tag, entry.stamp)
        if layer is None:
            self.problem("log", "budget abort entry of shot %d tag %d names no layer" %
                         (entry.shot, entry.tag))
            return
        if layer.fate is not None:
            return
        if not layer.complete or layer.admit_time is not None:
            self.problem("log", "budget abort entry of %s (%s, admit bit %s)" %
                         (layer.name(), layer.state, layer.admit_time))
            return
        self.abort_shot(layer, "budget", entry.stamp - LOG_REACH, ABORT_REACH + LOG_REACH)

    def settle_discards(self):
        # cycles in which a discard bit shows or, where a layer retired at the head lost it,
        # may have shown
        for layer in self.layers:
            if layer.discard_time is not None:
                layer.discard_range = (layer.discard_time, layer.discard_time)
            elif layer.fate is not None and layer.end is None:
                late = layer.fate_time + 2
                if layer.fate == "budget":
                    late = layer.fate_time + LOG_REACH + 1
                layer.discard_range = (layer.fate_time, late)
        ahead = (-1, -1)
        for layer in self.layers:
            if layer.end is not None:
                layer.free = (layer.end, layer.end)
            elif layer.discard_range is not None and ahead is not None:
                layer.free = (max(layer.discard_range[0], ahead[0]),
                              max(layer.discard_range[1], ahead[1]))
            else:
                layer.free = None
            ahead = layer.free

    def find_layer(self, shot_id, tag, time):
        if self.named_size != len(self.layers):
            self.named = {}
            for layer in self.layers:
                self.named.setdefault((layer.shot_id, layer.tag), []).append(layer)
            self.named_size = len(self.layers)
        found = None
        for layer in self.named.get((shot_id, tag), []):
            if layer.header_time > time:
                break
            found = layer
        return found


# the stretches of a trace file, split at each reset
def load(path):
    header = []
    epochs = []
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "reset":
                if current is None:
                    current = Trace(header)
                    current.epoch = len(epochs)
                current.cut = True
                current.done = int(fields[1])
                epochs.append(current)
                current = None
                continue
            if fields[0] in HEADER_LINES:
                header.append(fields)
                if current is not None:
                    current.read(fields)
                continue
            if current is None:
                current = Trace(header)
                current.epoch = len(epochs)
            current.read(fields)
    if current is None:
        current = Trace(header)
        current.epoch = len(epochs)
    epochs.append(current)
    return epochs
