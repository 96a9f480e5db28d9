import numpy as np

import fp16
import mlp

# constant tables

RSQRT_SEED = [0] * 16 + [
    64535, 62664, 60947, 59364, 57898, 56535, 55265, 54076, 52961, 51912, 50923, 49989,
    49104, 48265, 47467, 46707, 45983, 45292, 44630, 43997, 43390, 42808, 42248, 41710,
    41192, 40693, 40211, 39746, 39297, 38863, 38443, 38036, 37642, 37260, 36889, 36529,
    36179, 35840, 35509, 35188, 34875, 34571, 34274, 33985, 33703, 33427, 33159, 32897,
]

RECIP_SEED = [
    65028, 64035, 63072, 62138, 61231, 60350, 59494, 58662, 57852, 57065, 56299, 55554,
    54828, 54120, 53431, 52759, 52103, 51464, 50840, 50231, 49637, 49056, 48489, 47935,
    47393, 46864, 46346, 45839, 45344, 44859, 44384, 43919, 43464, 43019, 42582, 42154,
    41734, 41323, 40920, 40525, 40137, 39756, 39383, 39017, 38657, 38304, 37958, 37617,
    37283, 36954, 36631, 36314, 36003, 35696, 35395, 35099, 34808, 34521, 34239, 33962,
    33689, 33421, 33157, 32897,
]

EXP2 = [
    8388608, 8298246, 8208857, 8120432, 8032959, 7946428, 7860829, 7776152, 7692387,
    7609525, 7527555, 7446469, 7366255, 7286906, 7208412, 7130763, 7053950, 6977965,
    6902799, 6828442, 6754886, 6682122, 6610143, 6538938, 6468501, 6398822, 6329894,
    6261709, 6194258, 6127533, 6061528, 5996233, 5931642, 5867746, 5804539, 5742012,
    5680159, 5618973, 5558445, 5498570, 5439339, 5380747, 5322786, 5265449, 5208729,
    5152621, 5097117, 5042211, 4987896, 4934167, 4881016, 4828438, 4776426, 4724974,
    4674077, 4623728, 4573921, 4524651, 4475911, 4427697, 4380002, 4332820, 4286147,
    4239977, 4194304,
]

RSQRT_SEED_NP = np.array(RSQRT_SEED, dtype=np.int64)
RECIP_SEED_NP = np.array(RECIP_SEED, dtype=np.int64)
EXP2_NP = np.array(EXP2, dtype=np.int64)

ONE = 1 << 23
LOG2E_Q16 = 94548
T_MAX = (1 << 24) - 1

# registers

RO, WO, RW, W1C = "RO", "WO", "RW", "W1C"

LEVEL_RESET = [16, 22, 30, 42, 58, 80, 111, 153, 212, 294, 406, 561, 776, 1072, 1482, 2048]

# LEVEL fields
LEVEL_INT8 = 1 << 15
LEVEL_DENSE = 1 << 16
LEVEL_SCALE_SHIFT = 17
SCALE_RESET = 0x3C00
LEVEL_MASK = 0xFFFF8FFF
# the bits of a LEVEL word that descriptors below version 2 read
LEVEL_FP16_MASK = 0x10FFF

# offset: name, access, reset, mask, shadowed
REGISTERS = {
    0x000: ("ID", RO, 0x46544205, 0xFFFFFFFF, False),
    0x004: ("CTRL", WO, 0, 0x3, False),
    0x008: ("STATUS", RO, 0x8, 0x7F, False),
    0x00C: ("IRQ_STATUS", W1C, 0, 0xFFFF, False),
    0x010: ("IRQ_ENABLE", RW, 0, 0xFFFF, False),
    0x014: ("HINT_CTRL", RW, 0x10, 0x7F0773, True),
    0x018: ("MARGIN", RW, 0x008000, 0xFFFFFF, True),
    0x01C: ("ALPHA_FLOOR", RW, 0, 0x3FFFFF, True),
    0x020: ("SCENE_BASE_LO", RW, 0, 0xFFFFF000, False),
    0x024: ("SCENE_BASE_HI", RW, 0, 0xFF, False),
    0x028: ("RGBA_BASE_LO", RW, 0, 0xFFFFF000, True),
    0x02C: ("RGBA_BASE_HI", RW, 0, 0xFF, True),
    0x030: ("DEPTH_BASE_LO", RW, 0, 0xFFFFF000, True),
    0x034: ("DEPTH_BASE_HI", RW, 0, 0xFF, True),
    0x038: ("HINT_BASE_LO", RW, 0, 0xFFFFF000, True),
    0x03C: ("HINT_BASE_HI", RW, 0, 0xFF, True),
    0x040: ("IMG_TILES", RW, 0x0101, 0xFFFF, True),
    0x044: ("PRINCIPAL", RW, 0, 0xFFFFFFFF, True),
    0x048: ("INV_FX", RW, 0, 0xFFFFFF, True),
    0x04C: ("INV_FY", RW, 0, 0xFFFFFF, True),
    0x080: ("DT", RW, 0x000800, 0xFFFFFF, True),
    0x084: ("SEG_TABLE0", RW, 0x13578882, 0xFFFFFFFF, True),
    0x088: ("T_THRESH", RW, 0x000347, 0xFFFFFF, True),
    0x08C: ("DEPTH_SCALE", RW, 0x0800, 0xFFFF, True),
    0x090: ("BG_RG", RW, 0, 0xFFFFFFFF, True),
    0x094: ("BG_B", RW, 0, 0xFFFF, True),
    0x098: ("SEG_TABLE1", RW, 0x86428318, 0xFFFFFFFF, True),
    0x09C: ("CONTACT", RW, 0x7, 0xFFFF007F, True),
    0x0A0: ("HASH_K0", RW, 0x00000001, 0xFFFFFFFF, True),
    0x0A4: ("HASH_K1", RW, 0x9E3779B1, 0xFFFFFFFF, True),
    0x0A8: ("HASH_K2", RW, 0x30025795, 0xFFFFFFFF, True),
    0x0AC: ("PREV_HINT_BASE_LO", RW, 0, 0xFFFFF000, True),
    0x0B0: ("FOV_CTRL", RW, 0, 0x1, True),
    0x0B4: ("FOV_GAZE", RW, 0, 0xFFFFFFFF, True),
    0x0B8: ("FOV_RADII", RW, 0, 0xFFFFFFFF, True),
    0x0BC: ("PREV_HINT_BASE_HI", RW, 0, 0xFF, True),
    0x180: ("DQ_CTRL", RW, 0, 0xF, False),
    0x184: ("DQ_BASE_LO", RW, 0, 0xFFFFFF00, False),
    0x188: ("DQ_BASE_HI", RW, 0, 0xFF, False),
    0x18C: ("DQ_SIZE", RW, 0, 0xFF, False),
    0x190: ("DQ_PROD", RW, 0, 0xFF, False),
    0x194: ("DQ_CONS", RW, 0, 0xFF, False),
    0x198: ("HINT_STATUS", W1C, 0, 0x1, False),
}
PERF_NAMES = ["CYCLES", "RAYS", "EMITTED", "ISSUED", "COMPOSITED", "SQUASHED", "ENC_ISSUE",
              "ENC_WINDOW", "MLP_STALL", "SEGMENTS", "SLOT_CYCLES", "SLOTS_PEAK", "BINS_FULL",
              "BINS_AGED", "BIN_PEAK", "TERMINATED", "TERM_LAST", "ENC_KILL", "ENC_HELD",
              "ENC_GAP", "ENC_OPEN", "ENC_EMPTY", "TILES", "BINS_EARLY", "HINTED",
              "HINT_SKIPPED", "PROPOSAL", "MAIN"]
LANE_NAMES = ["ISSUE", "CREDIT", "NO_ELIGIBLE", "NO_THREAD", "POINTS", "SKIPS"]
LANES = 4
for _i, _name in enumerate(PERF_NAMES):
    REGISTERS[0x100 + 4 * _i] = (f"PERF_{_name}", RO, 0, 0xFFFFFFFF, False)
for _k in range(LANES):
    for _i, _name in enumerate(LANE_NAMES):
        REGISTERS[0x200 + 0x20 * _k + 4 * _i] = (f"PERF_LANE_{_name}{_k}", RO, 0, 0xFFFFFFFF, False)
for _i in range(12):
    _row, _col = divmod(_i, 4)
    REGISTERS[0x050 + 4 * _i] = (f"POSE{_i}", RW, 0x400000 if _col == _row else 0,
                                 0xFFFFFF, True)
for _l in range(16):
    REGISTERS[0x0C0 + 4 * _l] = (f"LEVEL{_l}", RW,
                                 LEVEL_RESET[_l] | (LEVEL_DENSE if _l < 2 else 0)
                                 | (SCALE_RESET << LEVEL_SCALE_SHIFT),
                                 LEVEL_MASK, True)
OFFSETS = {name: offset for offset, (name, *_rest) in REGISTERS.items()}

IRQ_FRAME_DONE = 1 << 0
IRQ_SCENE_DONE = 1 << 1
IRQ_ERR_AXI_WRITE = 1 << 4
IRQ_ERR_NO_SCENE = 1 << 5
IRQ_ERR_ORIGIN = 1 << 6
IRQ_ERR_QUEUE_BUSY = 1 << 12
IRQ_ERR_SCALE = 1 << 13

IRQ_ERR_HINT_OVERLAP = 1 << 14
IRQ_ERR_HINT_READ = 1 << 15

# CONTACT fields
CONTACT_PROPOSAL = 1 << 4
CONTACT_P_SHIFT = 5
CONTACT_WMIN_SHIFT = 16
# the bits of CONTACT that descriptors below version 4 read
CONTACT_BASE_MASK = 0xF

# HINT_CTRL and HINT_STATUS fields
HINT_READ = 1 << 0
HINT_WRITE = 1 << 1
HINT_CTRL_RESET = 0x10
HINT_STALE = 1 << 0
MARGIN_RESET = 0x008000
HINT_SURFACE_TILE_BYTES = 32

# DQ_CTRL.FORMAT, the descriptor version of the ring
DQ_FORMAT_SHIFT = 1
DESC_VERSION_BASE = 0
DESC_VERSION_FOV = 1
DESC_VERSION_INT8 = 2
DESC_VERSION_HINT = 3
DESC_VERSION_PROPOSAL = 4
DESC_VERSION_LAST = 7
DESC_FLAG_SCENE_LOAD = 1 << 1
DESC_FLAG_LATE_GAZE = 1 << 2

# written only while QUEUE_RUNNING and FRAME_BUSY are clear
QUEUE_LOCKED = (0x184, 0x188, 0x18C, 0x194)

SCENE_BYTES = 0x110000
FEAT_OFFSET = 0x10000
FINE_OFFSET = 0x1000


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat_s24(x):
    return max(-(1 << 23), min((1 << 23) - 1, x))


def origin_out_of_range(values):
    for row in range(3):
        t = signed(values[0x050 + 4 * (4 * row + 3)], 24)
        if t < -0x400000 or t >= 0x480000:
            return True
    return False


def hint_overlap(values):
    """reading and writing on and the two hint surfaces closer than 32 W H bytes"""
    ctrl = values[0x014]
    if not (ctrl & HINT_READ and ctrl & HINT_WRITE):
        return False
    size = HINT_SURFACE_TILE_BYTES * (values[0x040] & 0xFF) * ((values[0x040] >> 8) & 0xFF)
    write_base = (values[0x03C] << 32) | values[0x038]
    read_base = (values[0x0BC] << 32) | values[0x0AC]
    return abs(write_base - read_base) < size


def scale_refused(word):
    """an INT8 level whose SCALE exponent field is 0 or 31"""
    return bool(word & LEVEL_INT8) and ((word >> 27) & 0x1F) in (0, 31)


class Registers:
    """APB view of the register file with frame shadowing"""

    def __init__(self):
        self.values = {offset: spec[2] for offset, spec in REGISTERS.items()}
        self.scene_valid = False
        self.frame_busy = False
        self.queue_halted = False

    def queue_running(self):
        return bool(self.values[0x180] & 1) and not self.queue_halted

    def write(self, offset, data, strobe=0xF):
        """returns pslverr"""
        spec = REGISTERS.get(offset)
        if spec is None or offset & 3:
            return True
        _name, access, _reset, mask, _shadowed = spec
        if access == RO:
            return True
        if offset in QUEUE_LOCKED and (self.queue_running() or self.frame_busy):
            return True
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        data &= byte_mask & mask
        after = (self.values[offset] & ~(byte_mask & mask)) | data
        size, prod, cons = self.values[0x18C], self.values[0x190], self.values[0x194]
        if offset in (0x190, 0x194) and after > size or offset == 0x18C and after < max(prod, cons):
            return True
        if access == W1C:
            self.values[offset] &= ~data
        elif access == RW:
            self.values[offset] = (self.values[offset] & ~(byte_mask & mask)) | data
        if offset == 0x180 and not self.values[0x180] & 1:
            self.queue_halted = False
        return False

    def read(self, offset):
        """returns (prdata, pslverr)"""
        spec = REGISTERS.get(offset)
        if spec is None or offset & 3:
            return 0, True
        if spec[1] == WO:
            return 0, False
        return self.values[offset], False

    def load_scene(self):
        if self.values[0x180] & 1:
            self.values[0x00C] |= IRQ_ERR_QUEUE_BUSY
            return None
        self.scene_valid = True
        self.values[0x00C] |= IRQ_SCENE_DONE
        return (self.values[0x024] << 32) | self.values[0x020]

    def start_frame(self):
        """the shadow copy of an accepted frame start, or None when refused"""
        if self.values[0x180] & 1:
            self.values[0x00C] |= IRQ_ERR_QUEUE_BUSY
            return None
        if not self.scene_valid:
            self.values[0x00C] |= IRQ_ERR_NO_SCENE
            return None
        if origin_out_of_range(self.values):
            self.values[0x00C] |= IRQ_ERR_ORIGIN
            return None
        if any(scale_refused(self.values[0x0C0 + 4 * level]) for level in range(16)):
            self.values[0x00C] |= IRQ_ERR_SCALE
            return None
        if hint_overlap(self.values):
            self.values[0x00C] |= IRQ_ERR_HINT_OVERLAP
            return None
        return FrameConfig(dict(self.values))

    def hint_write_error(self):
        """a hint burst's write response other than OKAY"""
        self.values[0x00C] |= IRQ_ERR_AXI_WRITE
        self.values[0x198] |= HINT_STALE

    def hint_read_error(self):
        """a hint read burst's response other than OKAY"""
        self.values[0x00C] |= IRQ_ERR_HINT_READ

    def descriptor_frame(self, words):
        """the frame of a 64-word descriptor at the ring's version, or None when malformed

        The registers give FOV_GAZE and FOV_RADII for LATE_GAZE, as they
        stand in the accept cycle.
        """
        version = (self.values[0x180] >> DQ_FORMAT_SHIFT) & 7
        return descriptor_config(words, version, self.values)


# descriptor words: the low address words are taken whole, the others as the registers
DESC_ADDRESS_WORDS = (10, 12)
DESC_ADDRESS_HIGH_WORDS = (11, 13)
DESC_REGISTER_WORDS = tuple(range(16, 40)) + (40, 41, 42)
DESC_FOV_WORDS = (44, 45, 46)
DESC_LEVEL_WORDS = tuple(range(48, 64))
DESC_HINT_WORDS = (5, 6, 7, 15, 47)
DESC_HINT_ADDRESS_WORDS = (14, 43)


def descriptor_config(words, version, live):
    """FrameConfig of a descriptor read at a version, None when malformed

    live holds the register values of the accept cycle, used for LATE_GAZE
    and, at version 3, for HINT_STATUS.STALE. Words and bits that the version
    does not read are ignored, so below version 3 the hint registers keep
    their reset values.
    """
    if not DESC_VERSION_BASE <= version <= DESC_VERSION_LAST:
        raise ValueError(f"descriptor version {version}")
    values = {offset: spec[2] for offset, spec in REGISTERS.items()}
    for word in DESC_ADDRESS_WORDS:
        values[4 * word] = words[word]
    for word in DESC_ADDRESS_HIGH_WORDS + DESC_REGISTER_WORDS:
        values[4 * word] = words[word] & REGISTERS[4 * word][3]
    if version < DESC_VERSION_PROPOSAL:
        values[0x09C] &= CONTACT_BASE_MASK
    values[0x0B0] = values[0x0B4] = values[0x0B8] = 0
    if version >= DESC_VERSION_FOV:
        for word in DESC_FOV_WORDS:
            values[4 * word] = words[word] & REGISTERS[4 * word][3]
        if words[1] & DESC_FLAG_LATE_GAZE:
            values[0x0B4], values[0x0B8] = live[0x0B4], live[0x0B8]
    level_mask = LEVEL_MASK if version >= DESC_VERSION_INT8 else LEVEL_FP16_MASK
    for word in DESC_LEVEL_WORDS:
        values[4 * word] = words[word] & level_mask
    if version >= DESC_VERSION_HINT:
        for word in DESC_HINT_WORDS:
            values[4 * word] = words[word] & REGISTERS[4 * word][3]
        for word in DESC_HINT_ADDRESS_WORDS:
            values[4 * word] = words[word]
        values[0x198] = live.get(0x198, 0) if live is not None else 0

    malformed = (values[0x040] & 0xFF == 0 or values[0x040] >> 8 & 0xFF == 0
                 or origin_out_of_range(values)
                 or words[10] & 0xFFF or words[12] & 0xFFF
                 or words[1] & DESC_FLAG_SCENE_LOAD and words[8] & 0xFFF
                 or any(scale_refused(values[4 * word]) for word in DESC_LEVEL_WORDS)
                 or version >= DESC_VERSION_HINT and (words[14] & 0xFFF or words[43] & 0xFFF
                                                      or hint_overlap(values)))
    return None if malformed else FrameConfig(values)


class FrameConfig:
    def __init__(self, values):
        v = values
        self.values = v
        self.width = v[0x040] & 0xFF
        self.height = (v[0x040] >> 8) & 0xFF
        self.cx = v[0x044] & 0xFFFF
        self.cy = v[0x044] >> 16
        self.inv_fx = v[0x048]
        self.inv_fy = v[0x04C]
        pose = [signed(v[0x050 + 4 * i], 24) for i in range(12)]
        self.rot = [[pose[4 * i + j] for j in range(3)] for i in range(3)]
        self.trans = [pose[4 * i + 3] for i in range(3)]
        self.dt = v[0x080] or 1
        table = v[0x084] | (v[0x098] << 32)
        self.seg_table = [(table >> (4 * k)) & 0xF for k in range(16)]
        self.contact = v[0x09C] & 0xF
        self.proposal = bool(v[0x09C] & CONTACT_PROPOSAL)
        self.p = (v[0x09C] >> CONTACT_P_SHIFT) & 3
        self.wmin = (v[0x09C] >> CONTACT_WMIN_SHIFT) & 0xFFFF
        self.t_thresh = v[0x088]
        self.depth_scale = v[0x08C]
        self.bg = [v[0x090] & 0xFFFF, v[0x090] >> 16, v[0x094] & 0xFFFF]
        self.hash_k = [v[0x0A0 + 4 * i] & 0xFFF for i in range(3)]
        # levels hold (s, dense), with the format and scale of each level in int8 and scale
        self.levels = []
        self.int8 = []
        self.scale = []
        for level in range(16):
            word = v[0x0C0 + 4 * level]
            res = (word & 0xFFF) or 1
            self.levels.append((res, bool(word & LEVEL_DENSE) and res <= 23))
            self.int8.append(bool(word & LEVEL_INT8))
            self.scale.append((word >> LEVEL_SCALE_SHIFT) & 0x7FFF)
        self.fov_enable = bool(v[0x0B0] & 1)
        self.gaze = (signed(v[0x0B4], 16), signed(v[0x0B4] >> 16, 16))
        self.radii = (v[0x0B8] & 0xFFFF, v[0x0B8] >> 16)
        self.rgba_base = (v[0x02C] << 32) | v[0x028]
        self.depth_base = (v[0x034] << 32) | v[0x030]

        # hints, with the read flag as the frame takes it: READ and not STALE
        hint_ctrl = v.get(0x014, HINT_CTRL_RESET)
        self.hint_write = bool(hint_ctrl & HINT_WRITE)
        self.hint_read = bool(hint_ctrl & HINT_READ) and not v.get(0x198, 0) & HINT_STALE
        self.dilate = (hint_ctrl >> 4) & 7
        self.refresh = (hint_ctrl >> 8) & 7
        self.phase = (hint_ctrl >> 16) & 0x7F
        self.margin = v.get(0x018, MARGIN_RESET)
        self.alpha_floor = v.get(0x01C, 0)
        self.hint_base = (v.get(0x03C, 0) << 32) | v.get(0x038, 0)
        self.prev_hint_base = (v.get(0x0BC, 0) << 32) | v.get(0x0AC, 0)

    def segment_length(self, entry):
        value = self.seg_table[entry]
        return value if 1 <= value <= 8 else 8


# camera arithmetic, scalar forms

def rsqrt(n2):
    e = n2.bit_length() - 1
    j = e >> 1
    m = fp16.shift(n2, 14 - 2 * j)
    y = RSQRT_SEED[m >> 10]
    for _ in range(2):
        a = (y * y) >> 16
        b = (m * a) >> 14
        c = 3 * (1 << 16) - b
        y = (y * c) >> 17
    return y, j


def recip(d):
    a = abs(d)
    e = a.bit_length() - 1
    m = fp16.shift(a, 15 - e)
    y = RECIP_SEED[(m >> 9) & 63]
    for _ in range(2):
        b = (m * y) >> 15
        c = (1 << 17) - b
        y = (y * c) >> 16
    inv = fp16.shift(y, 22 - e)
    return -inv if d < 0 else inv


def transmittance_factor(sigma, delta, floor=0):
    """a = 2^-(sigma delta log2 e) in Q1.23 for an FP16 sigma, 2^23 where x lies below floor"""
    exponent = (sigma >> 10) & 0x1F
    if sigma == fp16.POS_INF:
        return 0
    if fp16.is_nan(sigma) or sigma & 0x8000 or exponent == 0:
        return ONE
    m = 1024 + (sigma & 0x3FF)
    e = exponent - 25
    q = m * delta * LOG2E_Q16
    x = min(fp16.shift(q, e - 19), (1 << 22) - 1)
    if x < floor:
        return ONE
    k = (x >> 10) & 63
    r = x & 0x3FF
    g = EXP2[k] - (((EXP2[k] - EXP2[k + 1]) * r) >> 10)
    return g >> (x >> 16)


def color_q23(h):
    """floor(clamp(value, 0, 1) 2^23), NaN as 0"""
    exponent = (h >> 10) & 0x1F
    if fp16.is_nan(h) or h & 0x8000 or exponent == 0:
        return 0
    if exponent >= 15:
        return ONE
    return fp16.shift(1024 + (h & 0x3FF), exponent - 2)


# vector forms

def _sat(x):
    return np.clip(x, -(1 << 23), (1 << 23) - 1)


def vrsqrt(n2):
    e = fp16.vbitlen(n2) - 1
    j = e >> 1
    m = fp16.vshift(n2, 14 - 2 * j)
    y = RSQRT_SEED_NP[m >> 10]
    for _ in range(2):
        a = (y * y) >> 16
        b = (m * a) >> 14
        c = 3 * (1 << 16) - b
        y = (y * c) >> 17
    return y, j


def vrecip(d):
    a = np.abs(d)
    e = fp16.vbitlen(a) - 1
    m = fp16.vshift(a, 15 - e)
    y = RECIP_SEED_NP[(m >> 9) & 63]
    for _ in range(2):
        b = (m * y) >> 15
        c = (1 << 17) - b
        y = (y * c) >> 16
    inv = fp16.vshift(y, 22 - e)
    return np.where(d < 0, -inv, inv)


def _transmittance_table(delta, floor=0):
    """a for every FP16 sigma at one delta and ALPHA_FLOOR"""
    h = np.arange(65536, dtype=np.int64)
    exponent = (h >> 10) & 0x1F
    m = 1024 + (h & 0x3FF)
    q = m * delta * LOG2E_Q16
    x = np.minimum(fp16.vshift(q, exponent - 25 - 19), (1 << 22) - 1)
    k = (x >> 10) & 63
    r = x & 0x3FF
    g = EXP2_NP[k] - (((EXP2_NP[k] - EXP2_NP[k + 1]) * r) >> 10)
    a = np.where(x < floor, ONE, g >> (x >> 16))
    zero = ((h & 0x8000) != 0) | (exponent == 0) | (exponent == 31)
    a = np.where(zero, ONE, a)
    a[fp16.POS_INF] = 0
    return a


COLOR_Q23 = np.array([color_q23(h) for h in range(65536)], dtype=np.int64)
WEIGHT = fp16.vfrom_fixed(np.arange(65537), 16)


class Scene:
    def __init__(self, image):
        image = bytes(image)
        if len(image) < SCENE_BYTES:
            image = image + bytes(SCENE_BYTES - len(image))
        self.image = image
        words = np.frombuffer(image, dtype="<u4", count=16 * 2048 * 8,
                              offset=FEAT_OFFSET).astype(np.int64)
        words = words.reshape(16, 2048, 8).transpose(0, 2, 1)
        self.words = words
        # per level and bank, the feature values as float64
        self.feat0 = fp16.DECODE[words & 0xFFFF]
        self.feat1 = fp16.DECODE[words >> 16]
        self.flat0 = self.feat0.reshape(16, 8 * 2048)
        self.flat1 = self.feat1.reshape(16, 8 * 2048)

        # the same words read as INT8 levels: entry i of a bank in the low half of
        # word i below 2048 and in the high half of word i - 2048 from there
        entries = np.concatenate([words & 0xFFFF, words >> 16], axis=2)
        self.int0 = (((entries & 0xFF) ^ 0x80) - 0x80).astype(np.float64).reshape(16, 8 * 4096)
        self.int1 = (((entries >> 8) ^ 0x80) - 0x80).astype(np.float64).reshape(16, 8 * 4096)

        coarse = np.unpackbits(np.frombuffer(image, dtype=np.uint8, count=512),
                               bitorder="little").astype(bool)
        fine = np.unpackbits(np.frombuffer(image, dtype=np.uint8, count=4096 * 8,
                                           offset=FINE_OFFSET).reshape(4096, 8),
                             axis=1, bitorder="little").astype(bool)
        self.coarse = coarse
        # coarse index c = cx + 16 cy + 256 cz, fine bit fx + 4 fy + 16 fz
        cells = (fine & coarse[:, None]).reshape(16, 16, 16, 4, 4, 4)
        self.occupied = np.ascontiguousarray(cells.transpose(0, 3, 1, 4, 2, 5)).reshape(64, 64, 64)
        self.box = occupied_box(coarse)

    def occupied_at(self, pos):
        """occupancy of (3, N) positions"""
        g = pos >> 18
        return self.occupied[g[2], g[1], g[0]]


def occupied_box(coarse):
    """(lo, hi) inclusive coarse bounds per axis, or None for an empty grid"""
    if not coarse.any():
        return None
    set_cells = coarse.reshape(16, 16, 16)
    lo, hi = [], []
    for axis in (2, 1, 0):
        other = tuple(a for a in range(3) if a != axis)
        used = np.nonzero(set_cells.any(axis=other))[0]
        lo.append(int(used[0]))
        hi.append(int(used[-1]))
    return lo, hi


class Frame:
    """the result of one frame"""

    def __init__(self, config, rgba, depth, counts):
        self.config = config
        self.rgba = rgba
        self.depth = depth
        self.counts = counts

    def rgba_surface(self):
        h, w = self.config.height, self.config.width
        tiles = self.rgba.reshape(h, 16, w, 16, 4).transpose(0, 2, 1, 3, 4)
        return np.ascontiguousarray(tiles).astype("<u2").tobytes()

    def depth_surface(self):
        h, w = self.config.height, self.config.width
        tiles = self.depth.reshape(h, 16, w, 16).transpose(0, 2, 1, 3)
        return np.ascontiguousarray(tiles).astype("<u2").tobytes()

    def hint_surface(self):
        """the 32-byte beats of the frame's hint surface, whether or not WRITE is set"""
        return hint_surface(self.config, self.hint.reshape(16 * self.config.height,
                                                           16 * self.config.width))


# foveation

REGION_TILES = 4
REGION_PIXELS = 64


def region_rate(config, rx, ry):
    if not config.fov_enable:
        return 1
    gx, gy = config.gaze
    x0, y0 = REGION_PIXELS * rx, REGION_PIXELS * ry
    dx = gx - max(x0, min(x0 + REGION_PIXELS - 1, gx))
    dy = gy - max(y0, min(y0 + REGION_PIXELS - 1, gy))
    d2 = dx * dx + dy * dy
    r1, r2 = config.radii
    if d2 <= r1 * r1:
        return 1
    if d2 <= r2 * r2:
        return 2
    return 4


def region_rates(config):
    """rates indexed [RY][RX]"""
    columns = -(-config.width // REGION_TILES)
    rows = -(-config.height // REGION_TILES)
    return [[region_rate(config, rx, ry) for rx in range(columns)] for ry in range(rows)]


def work_tiles(config):
    """(tx, ty, r) of every work tile in walk order"""
    tiles = []
    for ry, row in enumerate(region_rates(config)):
        for rx, r in enumerate(row):
            for j in range(REGION_TILES // r):
                for i in range(REGION_TILES // r):
                    tx, ty = REGION_TILES * rx + r * i, REGION_TILES * ry + r * j
                    if tx < config.width and ty < config.height:
                        tiles.append((tx, ty, r))
    return tiles


def output_tiles(config, tx, ty, r):
    """the output tiles of a work tile in the order they are written"""
    return [(tx + i, ty + j) for j in range(r) for i in range(r)
            if tx + i < config.width and ty + j < config.height]


def walk_counts(config):
    """work tiles, inside and outside rays and output tiles of the walk"""
    inside = 0
    written = 0
    tiles = work_tiles(config)
    for tx, ty, r in tiles:
        columns = min(16, 16 * (config.width - tx) // r)
        rows = min(16, 16 * (config.height - ty) // r)
        inside += columns * rows
        written += len(output_tiles(config, tx, ty, r))
    return {"work_tiles": len(tiles), "inside": inside, "outside": 256 * len(tiles) - inside,
            "tiles": written}


# hints from the previous frame

HINT_TILE_BYTES = 32
HINT_T_LSB = 10
HINT_NONE = 1 << 14
DILATE_MAX = 4
RATE_CODE = {1: 0, 2: 1, 4: 2}


def hint_blocks(config, surface):
    """halfwords of a hint surface of the frame's size as an image of blocks, [BY][BX]"""
    size = HINT_TILE_BYTES * config.width * config.height
    data = bytes(surface)
    if len(data) < size:
        raise ValueError(f"hint surface of {len(data)} bytes, the frame reads {size}")
    words = np.frombuffer(data, dtype="<u2", count=size // 2).astype(np.int64)
    tiles = words.reshape(config.height, config.width, 4, 4)
    return np.ascontiguousarray(tiles.transpose(0, 2, 1, 3)).reshape(4 * config.height,
                                                                      4 * config.width)


def window_hints(config, blocks):
    """least hint and coarsest code over the window of every block, each [BY][BX]

    Blocks outside the image are left out of the window.
    """
    d = min(config.dilate, DILATE_MAX)
    rows, cols = blocks.shape
    value = np.full((rows + 2 * d, cols + 2 * d), HINT_NONE, dtype=np.int64)
    code = np.full((rows + 2 * d, cols + 2 * d), -1, dtype=np.int64)
    value[d:d + rows, d:d + cols] = blocks >> 2
    code[d:d + rows, d:d + cols] = blocks & 3
    least = np.full((rows, cols), HINT_NONE, dtype=np.int64)
    coarsest = np.full((rows, cols), -1, dtype=np.int64)
    for j in range(2 * d + 1):
        for i in range(2 * d + 1):
            least = np.minimum(least, value[j:j + rows, i:i + cols])
            coarsest = np.maximum(coarsest, code[j:j + rows, i:i + cols])
    return least, coarsest


def ray_hints(config, surface, x0, y0, rate, failed=None):
    """hint h of inside rays given by the top-left pixel and rate of their block

    failed, when given, marks the rays whose work tile had a failing hint read.
    """
    x0 = np.asarray(x0, dtype=np.int64)
    y0 = np.asarray(y0, dtype=np.int64)
    rate = np.broadcast_to(np.asarray(rate, dtype=np.int64), x0.shape)
    if not config.hint_read or not len(x0):
        return np.zeros(x0.shape, dtype=np.int64)
    least, coarsest = window_hints(config, hint_blocks(config, surface))
    bx, by = x0 >> 2, y0 >> 2
    own = np.where(rate == 1, 0, np.where(rate == 2, 1, 2))
    hint = np.where(coarsest[by, bx] > own, 0, least[by, bx])
    if config.refresh:
        period = 1 << config.refresh
        hint = np.where((bx + by) % period == config.phase % period, 0, hint)
    if failed is not None:
        hint = np.where(failed, 0, hint)
    return hint


def work_tile_hints(config, prev_surface, tile_x, tile_y, rate, *, read_error=False):
    """hints of the 256 rays of a work tile, index 16 by + bx

    The work tile has top-left output tile (tile_x, tile_y) and rate 1, 2 or
    4; its ray (bx, by) has the pixel block with top-left pixel
    (16 tile_x + rate bx, 16 tile_y + rate by). prev_surface holds the hint
    surface the frame reads, 32 bytes per output tile in raster order, at
    least 32 W H bytes. A ray's hint is the least hint over the window of
    DILATE blocks around its home block, or 0 when the frame's read flag
    (READ and not STALE, config.hint_read) is clear, when the home block lies
    in the refresh stripe, when read_error says a hint read of the work tile
    failed, or when a block of the window has a coarser code than the ray's
    rate. Outside rays give 0.
    """
    index = np.arange(256, dtype=np.int64)
    x0 = 16 * tile_x + rate * (index % 16)
    y0 = 16 * tile_y + rate * (index // 16)
    inside = (x0 < 16 * config.width) & (y0 < 16 * config.height)
    hints = np.zeros(256, dtype=np.int64)
    if config.hint_read and not read_error:
        hints[inside] = ray_hints(config, prev_surface, x0[inside], y0[inside], rate)
    return [int(h) for h in hints]


def start_points(config, hint, t_near, t_far):
    """k0 and the start t of hit rays, as arrays"""
    hint = np.asarray(hint, dtype=np.int64)
    t_near = np.asarray(t_near, dtype=np.int64)
    t_far = np.asarray(t_far, dtype=np.int64)
    step = max(config.dt, 1)
    reciprocal = (1 << 24) // step
    d = (hint << HINT_T_LSB) - config.margin - t_near
    k0 = np.where((hint == 0) | (d <= 0), 0, (np.maximum(d, 0) * reciprocal) >> 24)
    start = t_near + k0 * step
    past = start > t_far
    return np.where(past, 0, k0), np.where(past, t_near, start)


def start_point(config, h, t_near, t_far):
    """(k0, t_start) of a hit ray with hint h, slab interval t_near to t_far

    With DT' = max(DT, 1), R = floor(2^24 / DT') and
    d = (h << 10) - MARGIN - t_near, k0 is 0 when h is 0 or d <= 0 and
    (d R) >> 24 otherwise, and t_start = t_near + k0 DT'. A t_start beyond
    t_far gives k0 = 0 and t_start = t_near. The ray keeps its grid points
    t_near + k DT' and starts at grid point k0.
    """
    k0, start = start_points(config, [h], [t_near], [t_far])
    return int(k0[0]), int(start[0])


def pixel_blocks(config):
    """the inside blocks and, for every pixel, the block that fills it

    Blocks are listed by their top-left pixel in raster order, so with
    foveation off they are the pixels themselves in raster order.
    """
    rows, cols = 16 * config.height, 16 * config.width
    py, px = np.meshgrid(np.arange(rows, dtype=np.int64),
                         np.arange(cols, dtype=np.int64), indexing="ij")
    px, py = px.ravel(), py.ravel()
    rates = np.array(region_rates(config), dtype=np.int64).reshape(-(-rows // 64), -(-cols // 64))
    rate = rates[py >> 6, px >> 6]
    top_left = (px % rate == 0) & (py % rate == 0)
    rank = np.cumsum(top_left) - 1
    source = rank[(py - py % rate) * cols + (px - px % rate)]
    keep = np.nonzero(top_left)[0]
    return {"x0": px[keep], "y0": py[keep], "rate": rate[keep], "source": source}


def generate_rays(config, box, blocks=None):
    """geometry of the ray of every inside block, as int64 arrays"""
    if blocks is None:
        blocks = pixel_blocks(config)
    u = 16 * blocks["x0"] + 8 * blocks["rate"] - config.cx
    v = 16 * blocks["y0"] + 8 * blocks["rate"] - config.cy
    xc = _sat((u * config.inv_fx) >> 12)
    yc = _sat((v * config.inv_fy) >> 12)
    zc = 1 << 20
    rot = config.rot
    dw = [(rot[i][0] * xc + rot[i][1] * yc + rot[i][2] * zc) >> 22 for i in range(3)]
    n2 = dw[0] * dw[0] + dw[1] * dw[1] + dw[2] * dw[2]
    miss = (n2 == 0) | (box is None)
    y, j = vrsqrt(np.where(n2 == 0, 1, n2))
    direction = [_sat(fp16.vshift(dw[i] * y, 6 - j)) for i in range(3)]

    lo_cell, hi_cell = box if box is not None else ([0] * 3, [15] * 3)
    t_near = np.zeros_like(n2)
    t_far = np.full_like(n2, T_MAX)
    inverse = []
    for i in range(3):
        d = direction[i]
        o = config.trans[i]
        box_lo = lo_cell[i] << 15
        box_hi = (hi_cell[i] + 1) << 15
        parallel = np.abs(d) < (1 << 10)
        inv = vrecip(np.where(parallel, 1 << 22, d))
        inv = np.where(parallel, 0, inv)
        inverse.append(inv)
        if not box_lo <= o < box_hi:
            miss = miss | parallel
        ta = (box_lo - o) * inv
        tb = (box_hi - o) * inv
        lo = -((-np.minimum(ta, tb)) >> 16)
        hi = np.maximum(ta, tb) >> 16
        t_near = np.where(parallel, t_near, np.maximum(t_near, lo))
        t_far = np.where(parallel, t_far, np.minimum(t_far, hi))
    hit = ~miss & (t_near <= t_far)
    return {
        "hit": hit, "t_near": t_near, "t_far": t_far,
        "dir": np.stack(direction), "inv": np.stack(inverse),
    }


def positions(config, direction, t):
    origin = np.array(config.trans, dtype=np.int64)[:, None]
    return np.clip((origin << 5) + ((t[None, :] * direction) >> 17), 0, (1 << 24) - 1)


def march(config, scene, rays, first_point=None, chunk=1 << 22):
    """occupied grid points of every hit ray, in ray and index order

    first_point, when given, holds the grid point k0 each hit ray starts at;
    k counts from the ray's unhinted t_near either way.
    """
    hit_index = np.nonzero(rays["hit"])[0]
    t_near = rays["t_near"][hit_index]
    t_far = rays["t_far"][hit_index]
    points = (t_far - t_near) // config.dt + 1
    if first_point is None:
        first_point = np.zeros(len(hit_index), dtype=np.int64)
    walked = points - first_point
    pieces = []
    start = 0
    while start < len(hit_index):
        stop = start + 1
        total = int(walked[start])
        while stop < len(hit_index) and total + int(walked[stop]) <= chunk:
            total += int(walked[stop])
            stop += 1
        count = walked[start:stop]
        first = np.concatenate([[0], np.cumsum(count)[:-1]]).astype(np.int64)
        owner = np.repeat(np.arange(start, stop), count)
        k = np.arange(total, dtype=np.int64) - first[owner - start] + first_point[owner]
        t = t_near[owner] + k * config.dt
        pos = positions(config, rays["dir"][:, hit_index[owner]], t)
        occupied = scene.occupied_at(pos)
        before = np.concatenate([[False], occupied[:-1]])
        contact = (k == first_point[owner]) | ~before
        keep = np.nonzero(occupied)[0]
        pieces.append((owner[keep], k[keep], t[keep], pos[:, keep], contact[keep],
                       k[keep] == points[owner[keep]] - 1))
        start = stop
    if pieces:
        owner, k, t, pos, contact, last = (np.concatenate([p[i] for p in pieces], axis=-1)
                                           for i in range(6))
    else:
        owner = k = t = np.zeros(0, dtype=np.int64)
        pos = np.zeros((3, 0), dtype=np.int64)
        contact = last = np.zeros(0, dtype=bool)
    count = np.bincount(owner, minlength=len(hit_index)).astype(np.int64)
    offset = np.concatenate([[0], np.cumsum(count)[:-1]]).astype(np.int64)
    return {"hit_index": hit_index, "points": points, "first_point": first_point,
            "walked": walked, "count": count, "offset": offset,
            "owner": owner, "k": k, "t": t, "pos": pos, "contact": contact, "last": last}


def corner_entries(config, level, pos):
    """bank and entry index of the eight corners of (3, N) positions at one level, (8, N) each"""
    res, dense = config.levels[level]
    mask = 0xFFF if config.int8[level] else 0x7FF
    k0, k1, k2 = config.hash_k
    cell = (pos * res) >> 24
    half = (res + 2) >> 1
    banks, indices = [], []
    for c in range(8):
        x = [cell[i] + ((c >> i) & 1) for i in range(3)]
        banks.append((x[0] & 1) + 2 * (x[1] & 1) + 4 * (x[2] & 1))
        h = [x[i] >> 1 for i in range(3)]
        if dense:
            indices.append(h[0] + half * (h[1] + half * h[2]))
        else:
            indices.append(((h[0] * k0) ^ (h[1] * k1) ^ (h[2] * k2)) & mask)
    return np.stack(banks), np.stack(indices)


def encode(config, scene, pos):
    """32 FP16 features per sample, (N, 32) patterns"""
    n = pos.shape[1]
    out = np.empty((n, 32), dtype=np.int64)
    for level, (res, _dense) in enumerate(config.levels):
        int8 = config.int8[level]
        xs = pos * res
        frac = (xs >> 8) & 0xFFFF
        w0 = WEIGHT[65536 - frac]
        w1 = WEIGHT[frac]
        pair = {}
        for b0 in range(2):
            for b1 in range(2):
                pair[b0, b1] = fp16.vmul(w1[0] if b0 else w0[0], w1[1] if b1 else w0[1])
        banks, indices = corner_entries(config, level, pos)
        if int8:
            entries = banks * 4096 + indices
            table0, table1 = scene.int0[level], scene.int1[level]
        else:
            entries = banks * 2048 + indices
            table0, table1 = scene.flat0[level], scene.flat1[level]
        p0, p1 = [], []
        for c in range(8):
            b = [(c >> i) & 1 for i in range(3)]
            w = fp16.vmul(pair[b[0], b[1]], w1[2] if b[2] else w0[2])
            p0.append(fp16.vmul(w, table0.take(entries[c])))
            p1.append(fp16.vmul(w, table1.take(entries[c])))
        for j, p in ((2 * level, p0), (2 * level + 1, p1)):
            total = fp16.vadd(fp16.vadd(fp16.vadd(p[0], p[1]), fp16.vadd(p[2], p[3])),
                              fp16.vadd(fp16.vadd(p[4], p[5]), fp16.vadd(p[6], p[7])))
            if int8:
                total = fp16.vmulscale(total, config.scale[level])
            out[:, j] = fp16.vbits(total)
    return out


def shade(config, scene, pos, chunk=1 << 15, head=mlp.MAIN):
    """features and MLP results of (3, N) positions"""
    n = pos.shape[1]
    result = np.empty((n, 4), dtype=np.int64)
    features = np.empty((n, 32), dtype=np.int64)
    for start in range(0, n, chunk):
        stop = min(n, start + chunk)
        features[start:stop] = encode(config, scene, pos[:, start:stop])
        result[start:stop] = mlp.evaluate_array(features[start:stop], head)
    return features, result


def composite(config, scene, samples, window=16, shader=None, tables=None):
    """accumulators of every hit ray, composited in index order up to termination

    Samples are shaded a window of indices at a time and only while their ray
    is live, so the samples behind a termination are never shaded (their
    result rows hold -1). shader, when given, maps sample indices to features
    and results in place of the encoder and the MLP. tables, when given, holds
    the transmittance tables of several deltas, and samples["table"] the row of
    each sample.
    """
    if shader is None:
        def shader(index):
            return shade(config, scene, samples["pos"][:, index])
    count, offset = samples["count"], samples["offset"]
    rays = len(count)
    total = len(samples["t"])
    if tables is None:
        tables = _transmittance_table(config.dt, config.alpha_floor)[None, :]
    row = samples.get("table", 0)
    t = samples["t"]
    trans = np.full(rays, ONE, dtype=np.int64)
    front = np.zeros(rays, dtype=np.int64)
    found = np.zeros(rays, dtype=bool)
    color = np.zeros((rays, 3), dtype=np.int64)
    depth = np.zeros(rays, dtype=np.int64)
    trans_after = np.full(total, -1, dtype=np.int64)
    result = np.full((total, 4), -1, dtype=np.int64)
    features = np.zeros((total, 32), dtype=np.int64)
    used = np.zeros(rays, dtype=np.int64)
    terminated = np.zeros(rays, dtype=bool)
    live = np.nonzero(count > 0)[0]
    base = 0
    while len(live):
        # shade the next window of every live ray
        span = np.minimum(count[live] - base, window)
        owner = np.repeat(live, span)
        first = np.concatenate([[0], np.cumsum(span)[:-1]])
        index = offset[owner] + base + np.arange(len(owner)) - np.repeat(first, span)
        features[index], result[index] = shader(index)
        for k in range(base, base + window):
            live = live[(count[live] > k) & ~terminated[live]]
            if not len(live):
                break
            index = offset[live] + k
            a = tables[row if np.isscalar(row) else row[index], result[index, 0]]
            opening = (a < ONE) & ~found[live]
            front[live[opening]] = t[index[opening]] >> HINT_T_LSB
            found[live[opening]] = True
            w = (trans[live] * (ONE - a)) >> 23
            trans[live] = (trans[live] * a) >> 23
            color[live] += (w[:, None] * COLOR_Q23[result[index, 1:4]]) >> 23
            depth[live] += (w * t[index]) >> 23
            trans_after[index] = trans[live]
            used[live] = k + 1
            terminated[live] = trans[live] < config.t_thresh
        base += window
        live = live[(count[live] > base) & ~terminated[live]]
    return {"trans": trans, "color": color, "depth": depth, "trans_after": trans_after,
            "used": used, "terminated": terminated, "features": features, "result": result,
            "front": front, "found": found}


def segments(config, samples, acc):
    """segment lengths n of every hit ray as a histogram, and where rays terminate

    The run is the idealized one: every segment is requested after the
    previous one is composited in full and a termination stops the marcher at
    once, so no sample is ever squashed. In the block the segment holding the
    termination can run on, which changes its n and so the histogram, but not
    the segment count.
    """
    count, offset = samples["count"], samples["offset"]
    contact, last = samples["contact"], samples["last"]
    limit = np.where(acc["terminated"], acc["used"], count)
    table = np.array([config.segment_length(k) for k in range(16)], dtype=np.int64)
    consumed = np.zeros_like(count)
    band = np.zeros_like(count)
    since = np.full_like(count, 3)
    live = np.arange(len(count))
    histogram = np.zeros(9, dtype=np.int64)
    where = {"term_first": 0, "term_middle": 0, "term_last": 0}
    while len(live):
        # cap is where the segment closes, n what it emits before the ray runs out
        cap = table[4 * band[live] + since[live]]
        remaining = count[live] - consumed[live]
        seen = np.zeros(len(live), dtype=bool)
        for j in range(8):
            inside = (j < np.minimum(cap, remaining)) & ~seen
            at = np.minimum(offset[live] + consumed[live] + j, max(len(contact) - 1, 0))
            hit = inside & contact[at] if len(contact) else inside & False
            if config.contact:
                cap = np.where(hit, np.minimum(cap, j + config.contact), cap)
            seen |= hit
        n = np.minimum(cap, remaining)
        stop = acc["terminated"][live] & (limit[live] - consumed[live] <= n)
        position = limit[live][stop] - 1 - consumed[live][stop]
        where["term_last"] += int(np.count_nonzero(position == n[stop] - 1))
        where["term_first"] += int(np.count_nonzero((position == 0) & (n[stop] > 1)))
        where["term_middle"] += int(np.count_nonzero((position > 0) & (position < n[stop] - 1)))
        n = np.minimum(n, limit[live] - consumed[live])
        histogram += np.bincount(n, minlength=9)
        consumed[live] += n
        after = np.maximum(offset[live] + consumed[live] - 1, 0)
        ended = (n == 0) | (consumed[live] == limit[live]) & acc["terminated"][live]
        ended |= consumed[live] == count[live]
        trans = acc["trans_after"][after] if len(last) else np.zeros(len(live), dtype=np.int64)
        band[live] = (trans < 0x600000).astype(np.int64) + (trans < 0x400000) + (trans < 0x200000)
        since[live] = np.where(seen, 0, np.minimum(since[live] + 1, 3))
        live = live[~ended]
    return histogram, where


# proposal pass

def proposal_delta(config, spacing):
    """delta of a sample spacing grid points apart, saturated to 24 bits"""
    return min(spacing * config.dt, T_MAX)


def interval_codes(config, w):
    """code of proposal weights: 0 below W, else m + 1 for the largest m with w >= W 2^m"""
    w = np.asarray(w, dtype=np.int64)
    limit = config.wmin << 7
    code = np.zeros_like(w)
    for m in range(config.p + 1):
        code = np.where(w >= limit << m, m + 1, code)
    return code


def band_of(trans):
    return int(trans < 0x600000) + int(trans < 0x400000) + int(trans < 0x200000)


def intervals(config, samples):
    """occupied intervals of every hit ray: the anchor's sample index and the contact rule"""
    owner, k = samples["owner"], samples["k"]
    number = k >> config.p
    new = np.ones(len(k), dtype=bool)
    new[1:] = (owner[1:] != owner[:-1]) | (number[1:] != number[:-1])
    anchor = np.nonzero(new)[0]
    a_owner, a_number = owner[anchor], number[anchor]
    # the first occupied interval of a ray is a contact interval whether or not it is
    # the ray's first interval, since every interval in front of it is empty
    contact = np.ones(len(anchor), dtype=bool)
    contact[1:] = (a_owner[1:] != a_owner[:-1]) | (a_number[1:] != a_number[:-1] + 1)
    count = np.bincount(a_owner, minlength=len(samples["count"])).astype(np.int64)
    offset = np.concatenate([[0], np.cumsum(count)[:-1]]).astype(np.int64)
    return {"anchor": anchor, "owner": a_owner, "number": a_number, "contact": contact,
            "count": count, "offset": offset, "of_sample": np.cumsum(new) - 1}


def proposal_weights(config, scene, samples, cut):
    """proposal sigma, alpha, w, T_P after each sample and codes of every occupied interval"""
    anchor = cut["anchor"]
    _features, result = shade(config, scene, samples["pos"][:, anchor], head=mlp.PROPOSAL)
    a_table = _transmittance_table(proposal_delta(config, 1 << config.p), config.alpha_floor)
    a = a_table[result[:, 0]]
    alpha = ONE - a
    count, offset = cut["count"], cut["offset"]
    trans = np.full(len(count), ONE, dtype=np.int64)
    w = np.zeros(len(anchor), dtype=np.int64)
    trans_after = np.zeros(len(anchor), dtype=np.int64)
    for m in range(int(count.max(initial=0))):
        live = np.nonzero(count > m)[0]
        index = offset[live] + m
        w[index] = (trans[live] * alpha[index]) >> 23
        trans[live] = (trans[live] * a[index]) >> 23
        trans_after[index] = trans[live]
    return {"sigma": result[:, 0], "alpha": alpha, "w": w, "trans_after": trans_after,
            "code": interval_codes(config, w)}


def proposal_segments(config, cut, weights):
    """the proposal segments of every ray up to the one that ends the ray or leaves T_P below W

    Every anchor gets the number of its segment and the count of anchors up to
    the end of that segment; a ray's taken anchors stop at its last segment.
    """
    table = [config.segment_length(k) for k in range(16)]
    limit = config.wmin << 7
    contact = cut["contact"].tolist()
    trans_after = weights["trans_after"].tolist()
    count, offset = cut["count"].tolist(), cut["offset"].tolist()
    number = np.zeros(len(contact), dtype=np.int64)
    segment_end = np.zeros(len(contact), dtype=np.int64)
    taken = np.zeros(len(count), dtype=np.int64)
    lengths = []
    for ray, (total, base) in enumerate(zip(count, offset)):
        consumed, band, since, own = 0, 0, 3, []
        while True:
            n = min(table[4 * band + since], total - consumed)
            seen = any(contact[base + consumed:base + consumed + n])
            number[base + consumed:base + consumed + n] = len(own)
            segment_end[base + consumed:base + consumed + n] = consumed + n
            own.append(n)
            consumed += n
            if n == 0 or consumed == total:
                break
            trans = trans_after[base + consumed - 1]
            if trans < limit:
                break
            band = band_of(trans)
            since = 0 if seen else min(since + 1, 3)
        taken[ray] = consumed
        lengths.append(own)
    return {"number": number, "segment_end": segment_end, "taken": taken, "lengths": lengths}


def main_samples(config, samples, cut, weights, taken):
    """the occupied grid points the main pass samples, in the intervals of the taken segments"""
    size = 1 << config.p
    code = weights["code"]
    spacing = np.where(code > 0, size >> np.maximum(code - 1, 0), 0)
    of_sample = cut["of_sample"]
    rank = np.arange(len(cut["anchor"])) - cut["offset"][cut["owner"]]
    in_taken = rank < taken[cut["owner"]]
    step = spacing[of_sample]
    first = samples["k"][cut["anchor"]][of_sample]
    keep = (step > 0) & in_taken[of_sample] & ((samples["k"] - first) % np.maximum(step, 1) == 0)
    index = np.nonzero(keep)[0]
    owner = samples["owner"][index]
    count = np.bincount(owner, minlength=len(samples["count"])).astype(np.int64)
    offset = np.concatenate([[0], np.cumsum(count)[:-1]]).astype(np.int64)
    anchor_of = of_sample[index]
    is_anchor = samples["k"][index] == samples["k"][cut["anchor"]][anchor_of]
    return {"index": index, "owner": owner, "k": samples["k"][index], "t": samples["t"][index],
            "pos": samples["pos"][:, index], "count": count, "offset": offset,
            "anchor_of": anchor_of, "step": step[index],
            "table": np.log2(np.maximum(step[index], 1)).astype(np.int64),
            "contact": is_anchor & cut["contact"][anchor_of]}


def main_segments(config, samples, cut, segments_of, main, acc):
    """segment counts of both passes in the idealized run, as segments() gives them, and
    the segments of every ray

    A main segment closes at its length, early by CONTACT, or when the main
    samples of its proposal segment are done. After a termination no further
    segment of either pass is taken.
    """
    size = 1 << config.p
    table = [config.segment_length(k) for k in range(16)]
    histogram = np.zeros(9, dtype=np.int64)
    proposal_histogram = np.zeros(9, dtype=np.int64)
    where = {"term_first": 0, "term_middle": 0, "term_last": 0}
    per_ray = np.zeros(len(segments_of["lengths"]), dtype=np.int64)
    number = segments_of["number"].tolist()
    anchor_of = main["anchor_of"].tolist()
    contact = main["contact"].tolist()
    k = main["k"].tolist()
    step = main["step"].tolist()
    trans_after = acc["trans_after"].tolist()
    points = samples["points"].tolist()
    interval = cut["number"].tolist()
    for ray, lengths in enumerate(segments_of["lengths"]):
        base, total = int(main["offset"][ray]), int(main["count"][ray])
        terminated = bool(acc["terminated"][ray])
        last_used = base + int(acc["used"][ray]) - 1
        band, since = 0, 3
        s = base
        stop = False
        for q, n_proposal in enumerate(lengths):
            proposal_histogram[n_proposal] += 1
            end = s
            while end < base + total and number[anchor_of[end]] == q:
                end += 1
            while s < end:
                cap = table[4 * band + since]
                n, seen = 0, False
                while s + n < end and n < cap:
                    if contact[s + n] and not seen:
                        seen = True
                        if config.contact:
                            cap = min(cap, n + config.contact)
                    n += 1
                if terminated and s <= last_used < s + n:
                    position = last_used - s
                    if position == n - 1:
                        where["term_last"] += 1
                    elif position == 0:
                        where["term_first"] += 1
                    else:
                        where["term_middle"] += 1
                    histogram[position + 1] += 1
                    per_ray[ray] += 1
                    stop = True
                    break
                histogram[n] += 1
                per_ray[ray] += 1
                s += n
                band = band_of(trans_after[s - 1]) if s > base else 0
                since = 0 if seen else min(since + 1, 3)
                last = s - 1
                bound = min(size * (interval[anchor_of[last]] + 1), points[ray])
                if s == end and n == cap and k[last] + step[last] < bound:
                    # unoccupied grid points of the interval are left to test
                    histogram[0] += 1
                    per_ray[ray] += 1
                    band = band_of(trans_after[s - 1])
                    since = min(since + 1, 3)
            if stop:
                break
        per_ray[ray] += len(lengths)
    return histogram, proposal_histogram, where, per_ray


def proposal_pass(config, scene, samples):
    """accumulators and counts of every hit ray with the proposal pass"""
    cut = intervals(config, samples)
    weights = proposal_weights(config, scene, samples, cut)
    segments_of = proposal_segments(config, cut, weights)
    main = main_samples(config, samples, cut, weights, segments_of["taken"])
    deltas = [proposal_delta(config, 1 << r) for r in range(4)]
    tables = np.stack([_transmittance_table(delta, config.alpha_floor) for delta in deltas])
    acc = composite(config, scene, main, tables=tables)

    # a termination ends the ray within the proposal segment of its sample
    taken = segments_of["taken"].copy()
    for ray in np.nonzero(acc["terminated"])[0]:
        last = main["offset"][ray] + acc["used"][ray] - 1
        taken[ray] = segments_of["segment_end"][main["anchor_of"][last]]
    segments_of["taken"] = taken
    segments_of["lengths"] = [trim(lengths, int(t)) for lengths, t in
                              zip(segments_of["lengths"], taken)]
    rank = np.arange(len(cut["anchor"])) - cut["offset"][cut["owner"]]
    in_taken = rank < taken[cut["owner"]]

    if config.wmin:
        acc["found"] = np.zeros(len(taken), dtype=bool)
        acc["front"] = np.zeros(len(taken), dtype=np.int64)
        opening = np.nonzero(in_taken & (weights["alpha"] != 0))[0]
        rays, first = np.unique(cut["owner"][opening], return_index=True)
        acc["found"][rays] = True
        acc["front"][rays] = samples["t"][cut["anchor"][opening[first]]] >> HINT_T_LSB

    histogram, proposal_histogram, where, ray_segments = main_segments(
        config, samples, cut, segments_of, main, acc)
    emitted_main = int(np.count_nonzero(in_taken[main["anchor_of"]]))
    detail = {"cut": cut, "weights": weights, "segments": segments_of, "main": main,
              "in_taken": in_taken, "ray_segments": ray_segments}
    counts = {"proposal": int(taken.sum()), "main_bound": emitted_main,
              "histogram": histogram, "proposal_histogram": proposal_histogram, "where": where}
    return acc, counts, detail


def trim(lengths, taken):
    """the proposal segments that hold the first taken anchors"""
    out, total = [], 0
    for n in lengths:
        if total >= taken and out:
            break
        out.append(n)
        total += n
    return out


def finalize(config, trans, color, depth):
    bgq = [min(b, 0x8000) << 8 for b in config.bg]
    channels = []
    for ch in range(3):
        value = np.minimum(color[:, ch] + ((trans * bgq[ch]) >> 23), ONE)
        channels.append(fp16.vbits(fp16.vfrom_fixed(value, 23)))
    channels.append(fp16.vbits(fp16.vfrom_fixed(ONE - trans, 23)))
    rgba = np.stack(channels, axis=1)
    out_depth = np.minimum(0xFFFF, (depth * config.depth_scale) >> 19)
    return rgba, out_depth


def block_hints(config, blocks, prev_surface=None, read_errors=()):
    """hint h of every inside block's ray

    read_errors lists the work tiles, by top-left output tile (tx, ty),
    whose hint reads had a response other than OKAY.
    """
    x0, y0, rate = blocks["x0"], blocks["y0"], blocks["rate"]
    if not config.hint_read:
        return np.zeros(len(x0), dtype=np.int64)
    if prev_surface is None:
        raise ValueError("the frame reads hints and no previous surface was given")
    failed = np.zeros(len(x0), dtype=bool)
    for tx, ty in read_errors:
        failed |= ((x0 >> 4) - (x0 >> 4) % rate == tx) & ((y0 >> 4) - (y0 >> 4) % rate == ty)
    return ray_hints(config, prev_surface, x0, y0, rate, failed)


def hint_surface(config, pixel_hint):
    """the hint surface of a frame from the hint of every pixel, raster order"""
    h, w = config.height, config.width
    blocks = pixel_hint.reshape(4 * h, 4, 4 * w, 4).min(axis=(1, 3))
    rates = np.array(region_rates(config), dtype=np.int64)
    tile_rate = np.repeat(np.repeat(rates, REGION_TILES, axis=0), REGION_TILES, axis=1)[:h, :w]
    code = np.vectorize(RATE_CODE.get)(tile_rate)
    words = (blocks << 2) | np.repeat(np.repeat(code, 4, axis=0), 4, axis=1)
    tiles = words.reshape(h, 4, w, 4).transpose(0, 2, 1, 3)
    return np.ascontiguousarray(tiles).astype("<u2").tobytes()


def render(config, scene, keep=False, prev_surface=None, read_errors=()):
    """the frame of a configuration; prev_surface is the hint surface the frame reads"""
    blocks = pixel_blocks(config)
    rays = generate_rays(config, scene.box, blocks)
    hints = block_hints(config, blocks, prev_surface, read_errors)
    hit_index = np.nonzero(rays["hit"])[0]
    first_point, _start = start_points(config, hints[hit_index], rays["t_near"][hit_index],
                                       rays["t_far"][hit_index])
    if config.proposal:
        first_point = first_point & ~((1 << config.p) - 1)
    samples = march(config, scene, rays, first_point)
    if config.proposal:
        acc, passes, detail = proposal_pass(config, scene, samples)
        histogram, where = passes["histogram"], passes["where"]
        proposal_histogram = passes["proposal_histogram"]
        proposal = passes["proposal"]
        bound = proposal + passes["main_bound"]
    else:
        acc = composite(config, scene, samples)
        histogram, where = segments(config, samples, acc)
        proposal_histogram = np.zeros(9, dtype=np.int64)
        proposal = 0
        bound = int(samples["count"].sum())
        detail = None

    # finalize once per block, then fill its pixels
    count = len(rays["hit"])
    block_trans = np.full(count, ONE, dtype=np.int64)
    block_color = np.zeros((count, 3), dtype=np.int64)
    block_depth = np.zeros(count, dtype=np.int64)
    block_front = np.zeros(count, dtype=np.int64)
    block_trans[hit_index] = acc["trans"]
    block_color[hit_index] = acc["color"]
    block_depth[hit_index] = acc["depth"]
    block_front[hit_index] = np.where(acc["found"], acc["front"], 0)
    block_rgba, block_out_depth = finalize(config, block_trans, block_color, block_depth)
    source = blocks["source"]
    rgba, out_depth = block_rgba[source], block_out_depth[source]
    pixel_hint = block_front[source]

    walk = walk_counts(config)
    main = int(acc["used"].sum())
    composited = proposal + main
    counts = {
        "rays": count,
        "hits": int(len(hit_index)),
        "misses": count - int(len(hit_index)),
        "outside": walk["outside"],
        "work_tiles": walk["work_tiles"],
        "tiles": walk["tiles"],
        "composited": composited,
        "terminated": int(acc["terminated"].sum()),
        "occupied": bound,
        "grid_points": int(samples["walked"].sum()),
        "emitted": composited,
        "squashed": 0,
        "segments": int(histogram.sum() + proposal_histogram.sum()),
        "segment_samples": {str(n): int(histogram[n]) for n in range(9) if histogram[n]},
        **where,
        "proposal": proposal,
        "main": main,
        "issued": composited,
        "hinted": int(np.count_nonzero(first_point)),
        "hint_skipped": int(first_point.sum()),
    }
    if config.proposal:
        counts["proposal_segments"] = int(proposal_histogram.sum())
        counts["proposal_segment_samples"] = {str(n): int(proposal_histogram[n]) for n in range(9)
                                              if proposal_histogram[n]}
    frame = Frame(config, rgba, out_depth, counts)
    frame.hint = pixel_hint
    frame.ray_hints = hints
    if keep:
        frame.blocks, frame.walk = blocks, walk
        frame.rays, frame.samples = rays, samples
        frame.features, frame.result = acc["features"], acc["result"]
        frame.acc = acc
        frame.proposal = detail
        frame.trans, frame.color_acc, frame.depth_acc = (block_trans[source], block_color[source],
                                                         block_depth[source])
    return frame
