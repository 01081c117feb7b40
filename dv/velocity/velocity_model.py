import math

TILE_PIXELS = 64
BEAT_PIXELS = 16
TILE_BEATS = 4
VELOCITY_PIXELS = 32
CORR_BITS = 40
PHASE_TOLERANCE = 2


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lag_one(frames):
    """Exact R of every pixel; frames[t][p] = (i, q)."""
    pixels = len(frames[0])
    result = []
    for p in range(pixels):
        re = im = 0
        for t in range(len(frames) - 1):
            a, b = frames[t + 1][p]
            c, d = frames[t][p]
            re += a * c + b * d
            im += b * c - a * d
        limit = 1 << (CORR_BITS - 1)
        assert -limit <= re < limit and -limit <= im < limit
        result.append((re, im))
    return result


def ideal_phase(re, im):
    if re == 0 and im == 0:
        return 0
    return signed(round(math.atan2(im, re) * 32768 / math.pi), 16)


def phase_error(got, re, im):
    """Distance modulo 2^16 between a phase and the rounded atan2 of R."""
    diff = (got - ideal_phase(re, im)) % 65536
    return diff - 65536 if diff >= 32768 else diff


def velocity_beats(tiles):
    """Expected beats of a job: per beat a list of 32 R values, or None for a padding beat."""
    beats = []
    for frames in tiles:
        corr = lag_one(frames)
        for half in range(TILE_PIXELS // VELOCITY_PIXELS):
            beats.append(corr[VELOCITY_PIXELS * half:VELOCITY_PIXELS * (half + 1)])
    while len(beats) % 4:
        beats.append(None)
    return beats


def pack_beat(pixels):
    word = 0
    for k, (i, q) in enumerate(pixels):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * k)
    return word


def unpack_phases(word):
    return [signed(word >> (16 * k), 16) for k in range(VELOCITY_PIXELS)]
