from mpc_word_model import NUM_CLASSES, NUM_STAGES

ADDR_CTRL = 0x008
ADDR_LEAD = 0x030
ADDR_COOLDOWN = 0x034
ADDR_DEFER_MAX = 0x038
ADDR_SHIFT = 0x03C
STAGE_BASE = 0x100
STAGE_STRIDE = 0x080
COEF_BASE = 0x400

OFS_BUDGET_LO = 0x00
OFS_BUDGET_HI = 0x04
OFS_C1 = 0x08
OFS_C2 = 0x0C
OFS_BIAS = 0x10
OFS_TRIM_BASE = 0x1C
OFS_TRIM_GAIN = 0x20
OFS_TRIM_SHIFT = 0x24
OFS_TRIM_LIMIT_LO = 0x28
OFS_TRIM_LIMIT_HI = 0x2C

CTRL_COMMIT = 1 << 1
CTRL_FLUSH = 1 << 2


# the commit copies these with the estimator, the rest between two evaluations
ESTIMATE_FIELDS = ("coef", "shift", "bias", "lead")


def stage_address(stage, offset):
    return STAGE_BASE + STAGE_STRIDE * stage + offset


def copy_group(address):
    address &= 0xFFC
    if address >= COEF_BASE or address in (ADDR_SHIFT, ADDR_LEAD):
        return "estimate"
    if address in (ADDR_COOLDOWN, ADDR_DEFER_MAX):
        return "decision"
    if STAGE_BASE <= address < STAGE_BASE + STAGE_STRIDE * NUM_STAGES:
        offset = (address - STAGE_BASE) % STAGE_STRIDE
        if OFS_BIAS <= offset < OFS_BIAS + 4 * NUM_CLASSES:
            return "estimate"
        if offset <= OFS_TRIM_LIMIT_HI:
            return "decision"
    return None


class Params:

    def __init__(self):
        self.coef = [[0] * 64 for _ in range(NUM_STAGES)]
        self.shift = [0] * NUM_STAGES
        self.bias = [[0] * NUM_CLASSES for _ in range(NUM_STAGES)]
        self.lead = 64
        self.cooldown = 256
        self.defer_max = 4
        self.budget = [(1 << 48) - 1] * NUM_STAGES
        self.c1 = [0] * NUM_STAGES
        self.c2 = [0] * NUM_STAGES
        self.trim_base = [0] * NUM_STAGES
        self.trim_gain = [0] * NUM_STAGES
        self.trim_shift = [0] * NUM_STAGES
        self.trim_limit = [0] * NUM_STAGES

    def combine(self, estimate):
        merged = Params()
        merged.__dict__.update(self.__dict__)
        for name in ESTIMATE_FIELDS:
            setattr(merged, name, getattr(estimate, name))
        return merged

    def thermal_key(self):
        return (tuple(self.c1), tuple(self.c2), tuple(map(tuple, self.bias)), tuple(self.trim_base),
                tuple(self.trim_gain), tuple(self.trim_shift), tuple(self.trim_limit))


class RegisterFile:

    def __init__(self, section2=True, trim=True):
        self.section2 = section2
        self.trim = trim
        self.fields = {}
        self.values = {}
        self.fields[ADDR_LEAD] = 0xFFFF
        self.fields[ADDR_COOLDOWN] = 0xFFFF
        self.fields[ADDR_DEFER_MAX] = 0xFF
        self.fields[ADDR_SHIFT] = 0x3F3F3F3F
        self.values[ADDR_LEAD] = 64
        self.values[ADDR_COOLDOWN] = 256
        self.values[ADDR_DEFER_MAX] = 4
        for stage in range(NUM_STAGES):
            self.fields[stage_address(stage, OFS_BUDGET_LO)] = 0xFFFFFFFF
            self.fields[stage_address(stage, OFS_BUDGET_HI)] = 0xFFFF
            self.values[stage_address(stage, OFS_BUDGET_LO)] = 0xFFFFFFFF
            self.values[stage_address(stage, OFS_BUDGET_HI)] = 0xFFFF
            self.fields[stage_address(stage, OFS_C1)] = 0xFFFFFFFF
            if section2 and stage >= 2:
                self.fields[stage_address(stage, OFS_C2)] = 0xFFFFFFFF
            for k in range(NUM_CLASSES):
                self.fields[stage_address(stage, OFS_BIAS + 4 * k)] = 0xFFFF
            if trim:
                self.fields[stage_address(stage, OFS_TRIM_BASE)] = 0xFFFF
                self.fields[stage_address(stage, OFS_TRIM_GAIN)] = 0xFFFFFFFF
                self.fields[stage_address(stage, OFS_TRIM_SHIFT)] = 0x3F
                self.fields[stage_address(stage, OFS_TRIM_LIMIT_LO)] = 0xFFFFFFFF
                self.fields[stage_address(stage, OFS_TRIM_LIMIT_HI)] = 0xFFFF
            for channel in range(64):
                self.fields[COEF_BASE + 4 * (64 * stage + channel)] = 0x3FFFF

    def write(self, address, data, strobe):
        address &= 0xFFC
        if address not in self.fields:
            return
        lanes = 0
        for byte in range(4):
            if strobe >> byte & 1:
                lanes |= 0xFF << (8 * byte)
        old = self.values.get(address, 0)
        self.values[address] = ((old & ~lanes) | (data & lanes)) & self.fields[address]

    def read(self, address):
        return self.values.get(address, 0)

    def params(self):
        p = Params()
        for stage in range(NUM_STAGES):
            p.coef[stage] = [self.read(COEF_BASE + 4 * (64 * stage + c)) for c in range(64)]
            p.shift[stage] = (self.read(ADDR_SHIFT) >> (8 * stage)) & 0x3F
            p.bias[stage] = [self.read(stage_address(stage, OFS_BIAS + 4 * k))
                             for k in range(NUM_CLASSES)]
            p.budget[stage] = (self.read(stage_address(stage, OFS_BUDGET_HI)) << 32
                               | self.read(stage_address(stage, OFS_BUDGET_LO)))
            p.c1[stage] = self.read(stage_address(stage, OFS_C1))
            p.c2[stage] = self.read(stage_address(stage, OFS_C2))
            p.trim_base[stage] = self.read(stage_address(stage, OFS_TRIM_BASE))
            p.trim_gain[stage] = self.read(stage_address(stage, OFS_TRIM_GAIN))
            p.trim_shift[stage] = self.read(stage_address(stage, OFS_TRIM_SHIFT))
            p.trim_limit[stage] = (self.read(stage_address(stage, OFS_TRIM_LIMIT_HI)) << 32
                                   | self.read(stage_address(stage, OFS_TRIM_LIMIT_LO)))
        p.lead = self.read(ADDR_LEAD)
        p.cooldown = self.read(ADDR_COOLDOWN)
        p.defer_max = self.read(ADDR_DEFER_MAX)
        return p
