import numpy as np

import fp16

# weights in 1/64, features in units of 2^-24, so sums are in units of 2^-30
FRAC = 30
SIGMA_DENSE = 1024
SIGMA_HASHED = 16
SIGMA_BIAS = -128
COLOR_BIAS = 32
HASHED_LEVELS = range(2, 15)
CONTROL_SIGMA = 30
CONTROL_COLOR = 31
CONTROL_LIMIT = 1024
NEGATIVE_LIMIT = 512

NEG_ONE = 0xBC00
OUT_OF_RANGE = (0x4000, 0xB800, 0x7C00)

# proposal head: the two dense levels only, steeper and with a larger bias
MAIN, PROPOSAL = 0, 1
PROPOSAL_DENSE = 1536
PROPOSAL_BIAS = -192


def feature_units(h):
    """value * 2^24 of a finite FP16 pattern, 0 for zero, subnormal or special"""
    exponent = (h >> 10) & 0x1F
    if exponent == 0 or exponent == 31:
        return 0
    magnitude = (1024 + (h & 0x3FF)) << (exponent - 1)
    return -magnitude if h & 0x8000 else magnitude


NORMAL, IS_NAN, HIGH, LOW, NEGATIVE = range(5)


def control_class(h):
    if fp16.is_nan(h):
        return IS_NAN
    exponent = (h >> 10) & 0x1F
    if exponent == 31:
        units = 1 << 60
    elif exponent == 0:
        units = 0
    else:
        units = (1024 + (h & 0x3FF)) << (exponent - 1)
    if h & 0x8000:
        units = -units
    if units >= CONTROL_LIMIT << 24:
        return HIGH
    if units <= -(CONTROL_LIMIT << 24):
        return LOW
    if units <= -(NEGATIVE_LIMIT << 24):
        return NEGATIVE
    return NORMAL


def proposal_class(h):
    """feature 31 of a proposal request: +inf in [512, 1024), NaN in (-1024, -512]"""
    exponent = (h >> 10) & 0x1F
    if fp16.is_nan(h) or exponent == 0:
        return NORMAL
    units = 1 << 60 if exponent == 31 else (1024 + (h & 0x3FF)) << (exponent - 1)
    if units >= NEGATIVE_LIMIT << 24 and units < CONTROL_LIMIT << 24:
        return LOW if h & 0x8000 else HIGH
    return NORMAL


def evaluate_proposal(features):
    """(sigma, 0, 0, 0) of the proposal head"""
    v = [feature_units(h) for h in features]
    sigma_class = control_class(features[CONTROL_SIGMA])
    if sigma_class in (IS_NAN, LOW):
        return fp16.NAN, 0, 0, 0
    if sigma_class == HIGH:
        return fp16.POS_INF, 0, 0, 0
    if sigma_class == NEGATIVE:
        return NEG_ONE, 0, 0, 0
    special = proposal_class(features[CONTROL_COLOR])
    if special == HIGH:
        return fp16.POS_INF, 0, 0, 0
    if special == LOW:
        return fp16.NAN, 0, 0, 0
    total = PROPOSAL_DENSE * (v[0] + v[2]) + (PROPOSAL_BIAS << 24)
    return fp16.from_signed(max(0, total), FRAC), 0, 0, 0


def evaluate(features, head=MAIN):
    """(sigma, red, green, blue) FP16 patterns of 32 FP16 feature patterns"""
    if head == PROPOSAL:
        return evaluate_proposal(features)
    v = [feature_units(h) for h in features]

    sigma_class = control_class(features[CONTROL_SIGMA])
    if sigma_class in (IS_NAN, LOW):
        sigma = fp16.NAN
    elif sigma_class == HIGH:
        sigma = fp16.POS_INF
    elif sigma_class == NEGATIVE:
        sigma = NEG_ONE
    else:
        total = SIGMA_DENSE * (v[0] + v[2]) + (SIGMA_BIAS << 24)
        for level in HASHED_LEVELS:
            total += SIGMA_HASHED * v[2 * level]
        sigma = fp16.from_signed(max(0, total), FRAC)

    color_class = control_class(features[CONTROL_COLOR])
    if color_class in (IS_NAN, HIGH):
        red = green = blue = fp16.NAN
    elif color_class == LOW:
        red, green, blue = OUT_OF_RANGE
    else:
        red = fp16.from_signed(32 * v[1] + (COLOR_BIAS << 24), FRAC)
        green = fp16.from_signed(32 * v[3] + (COLOR_BIAS << 24), FRAC)
        total = -16 * v[1] - 16 * v[3] + (COLOR_BIAS << 24)
        for level in HASHED_LEVELS:
            total += v[2 * level + 1]
        blue = fp16.from_signed(total, FRAC)
    return sigma, red, green, blue


def _units_table():
    return np.array([feature_units(h) for h in range(65536)], dtype=np.int64)


def _class_table():
    return np.array([control_class(h) for h in range(65536)], dtype=np.int64)


UNITS = _units_table()
CLASSES = _class_table()
PROPOSAL_CLASSES = np.array([proposal_class(h) for h in range(65536)], dtype=np.int64)


def evaluate_proposal_array(features):
    v = UNITS[features]
    total = PROPOSAL_DENSE * (v[:, 0] + v[:, 2]) + (PROPOSAL_BIAS << 24)
    sigma = fp16.vfrom_signed(np.maximum(total, 0), FRAC)
    special = PROPOSAL_CLASSES[features[:, CONTROL_COLOR]]
    sigma = np.where(special == HIGH, fp16.POS_INF, sigma)
    sigma = np.where(special == LOW, fp16.NAN, sigma)
    sigma_class = CLASSES[features[:, CONTROL_SIGMA]]
    sigma = np.where((sigma_class == IS_NAN) | (sigma_class == LOW), fp16.NAN, sigma)
    sigma = np.where(sigma_class == HIGH, fp16.POS_INF, sigma)
    sigma = np.where(sigma_class == NEGATIVE, NEG_ONE, sigma)
    zeros = np.zeros_like(sigma)
    return np.stack([sigma, zeros, zeros, zeros], axis=1)


def evaluate_array(features, head=MAIN):
    """vector form of evaluate on an (N, 32) array of patterns, (N, 4) out"""
    features = np.asarray(features, dtype=np.int64)
    if head == PROPOSAL:
        return evaluate_proposal_array(features)
    v = UNITS[features]

    total = SIGMA_DENSE * (v[:, 0] + v[:, 2]) + (SIGMA_BIAS << 24)
    for level in HASHED_LEVELS:
        total = total + SIGMA_HASHED * v[:, 2 * level]
    sigma = fp16.vfrom_signed(np.maximum(total, 0), FRAC)
    sigma_class = CLASSES[features[:, CONTROL_SIGMA]]
    sigma = np.where((sigma_class == IS_NAN) | (sigma_class == LOW), fp16.NAN, sigma)
    sigma = np.where(sigma_class == HIGH, fp16.POS_INF, sigma)
    sigma = np.where(sigma_class == NEGATIVE, NEG_ONE, sigma)

    red = fp16.vfrom_signed(32 * v[:, 1] + (COLOR_BIAS << 24), FRAC)
    green = fp16.vfrom_signed(32 * v[:, 3] + (COLOR_BIAS << 24), FRAC)
    total = -16 * v[:, 1] - 16 * v[:, 3] + (COLOR_BIAS << 24)
    for level in HASHED_LEVELS:
        total = total + v[:, 2 * level + 1]
    blue = fp16.vfrom_signed(total, FRAC)
    colors = [red, green, blue]
    color_class = CLASSES[features[:, CONTROL_COLOR]]
    for channel in range(3):
        colors[channel] = np.where((color_class == IS_NAN) | (color_class == HIGH),
                                   fp16.NAN, colors[channel])
        colors[channel] = np.where(color_class == LOW, OUT_OF_RANGE[channel],
                                   colors[channel])
    return np.stack([sigma] + colors, axis=1)


def evaluate_proposal_float(features):
    f = np.where(np.isfinite(features), features, 0.0)
    sigma = np.maximum(24.0 * (f[:, 0] + f[:, 2]) - 3.0, 0.0)
    special = features[:, CONTROL_COLOR]
    magnitude = np.abs(special)
    band = (magnitude >= NEGATIVE_LIMIT) & (magnitude < CONTROL_LIMIT)
    sigma = np.where(band & (special > 0), np.inf, sigma)
    sigma = np.where(band & (special < 0), np.nan, sigma)
    control = features[:, CONTROL_SIGMA]
    sigma = np.where(np.isnan(control) | (control <= -CONTROL_LIMIT), np.nan, sigma)
    sigma = np.where(control >= CONTROL_LIMIT, np.inf, sigma)
    negative = (control > -CONTROL_LIMIT) & (control <= -NEGATIVE_LIMIT)
    sigma = np.where(negative, -1.0, sigma)
    zeros = np.zeros_like(sigma)
    return np.stack([sigma, zeros, zeros, zeros], axis=1)


def evaluate_float(features, head=MAIN):
    """the same function in float64 on real-valued features, (N, 4) out"""
    features = np.asarray(features, dtype=np.float64)
    if head == PROPOSAL:
        return evaluate_proposal_float(features)
    f = np.where(np.isfinite(features), features, 0.0)

    sigma = 16.0 * (f[:, 0] + f[:, 2]) - 2.0
    for level in HASHED_LEVELS:
        sigma = sigma + f[:, 2 * level] / 4.0
    sigma = np.maximum(sigma, 0.0)
    control = features[:, CONTROL_SIGMA]
    sigma = np.where(np.isnan(control) | (control <= -CONTROL_LIMIT), np.nan, sigma)
    sigma = np.where(control >= CONTROL_LIMIT, np.inf, sigma)
    negative = (control > -CONTROL_LIMIT) & (control <= -NEGATIVE_LIMIT)
    sigma = np.where(negative, -1.0, sigma)

    red = 0.5 + f[:, 1] / 2.0
    green = 0.5 + f[:, 3] / 2.0
    blue = 0.5 - f[:, 1] / 4.0 - f[:, 3] / 4.0
    for level in HASHED_LEVELS:
        blue = blue + f[:, 2 * level + 1] / 64.0
    colors = [red, green, blue]
    control = features[:, CONTROL_COLOR]
    for channel, special in enumerate((2.0, -0.5, np.inf)):
        colors[channel] = np.where(np.isnan(control) | (control >= CONTROL_LIMIT),
                                   np.nan, colors[channel])
        colors[channel] = np.where(control <= -CONTROL_LIMIT, special, colors[channel])
    return np.stack([sigma] + colors, axis=1)
