from math import isqrt

CORDIC_STEPS = 16
Q_STEPS = 14
KINV = 39797
KINV2 = 24167
KGAIN = 107922
R_WIDTH = 24
Q_WIDTH = 18
ONE_Q = 1 << 16


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# NOISE VALUES

def _table():
    table = []
    for index in range(256):
        power, fraction = index >> 7, index & 127
        midpoint = (257 + 2 * fraction) << power
        table.append((isqrt((1 << 34) * 256 // midpoint) + 1) >> 1)
    return table


INV_SQRT_TABLE = _table()


def noise_values(inv_noise):
    """sigma with 18 fraction bits and sigma^2 in UQ4.12 from 1/sigma^2 in UQ12.4."""
    v = inv_noise if inv_noise else 1
    exponent = v.bit_length() - 1
    normalized = v << (15 - exponent)
    index = (exponent & 1) * 128 + ((normalized >> 8) & 127)
    t = INV_SQRT_TABLE[index]
    half = exponent >> 1
    if half <= 4:
        sigma = t << (4 - half)
    else:
        sigma = (t + (1 << (half - 5))) >> (half - 4)
    noise = min(65535, (t * t + (1 << (15 + 2 * half))) >> (16 + 2 * half))
    return sigma, noise


# CORDIC

def compensate(value, gain, width):
    return wrap((value * gain + 32768) >> 16, width)


def vector(x, y, width):
    flip = x < 0
    if flip:
        x, y = wrap(-x, width), wrap(-y, width)
    directions = []
    for step in range(CORDIC_STEPS):
        negative = y < 0
        directions.append(negative)
        if not negative:
            x, y = x + (y >> step), y - (x >> step)
        else:
            x, y = x - (y >> step), y + (x >> step)
        x, y = wrap(x, width), wrap(y, width)
    return x, (flip, directions)


def rotate(a, b, rotation, steps, width):
    flip, directions = rotation
    if flip:
        a, b = wrap(-a, width), wrap(-b, width)
    for step in range(steps):
        if not directions[step]:
            a, b = a + (b >> step), b - (a >> step)
        else:
            a, b = a - (b >> step), b + (a >> step)
        a, b = wrap(a, width), wrap(b, width)
    return a, b


# SORTED QR

def rounded(value, shift, low, high):
    return min(high, max(low, (value + (1 << (shift - 1))) >> shift))


def sorted_qr(item):
    """chan_group_t fields for one qr_in_t item (both as unpacked dicts)."""
    layers = min(item["layers"], 4)
    ports = min(item["ports"], 8)
    h = [[(item["h"][row][col]["i"], item["h"][row][col]["q"])
          if row < ports and col < layers else (0, 0)
          for col in range(4)] for row in range(8)]

    # Column sort
    keys = []
    for col in range(4):
        norm = sum((h[row][col][0] >> 6) ** 2 + (h[row][col][1] >> 6) ** 2 for row in range(8))
        keys.append((1 << 23 if col >= layers else 0) + norm)
    perm = [0] * 4
    for col in range(4):
        rank = sum(1 for j in range(4) if keys[j] < keys[col] or (keys[j] == keys[col] and j < col))
        perm[rank] = col

    # Noise values
    sigma, noise = noise_values(item["inv_noise"])
    s0 = sigma if item["regularize"] else 0

    # Systolic array
    rd = [s0] * 4
    ru = [[[0, 0] for _ in range(4)] for _ in range(4)]
    q = [[[0, 0] for _ in range(8)] for _ in range(4)]
    for row in range(8):
        x = [[h[row][perm[j]][0] << 5, h[row][perm[j]][1] << 5] for j in range(4)]
        xq = [[ONE_Q if (c == row and row < ports) else 0, 0] for c in range(8)]
        for i in range(4):
            if x[i] == [0, 0]:
                # A row that passes level 0 must carry the gain of a rotated row
                if i == 0:
                    x = [[compensate(v, KGAIN, R_WIDTH) for v in pair] for pair in x]
                    xq = [[compensate(v, KGAIN, Q_WIDTH) for v in pair] for pair in xq]
                continue

            # Entry compensation
            gain = KINV if i == 0 else KINV2
            for j in range(i, 4):
                x[j] = [compensate(v, gain, R_WIDTH) for v in x[j]]
            xq = [[compensate(v, gain, Q_WIDTH) for v in pair] for pair in xq]

            # Phase
            m, phase = vector(x[i][0], x[i][1], R_WIDTH)
            for j in range(i + 1, 4):
                x[j] = list(rotate(x[j][0], x[j][1], phase, CORDIC_STEPS, R_WIDTH))
            for c in range(8):
                xq[c] = list(rotate(xq[c][0], xq[c][1], phase, Q_STEPS, Q_WIDTH))

            # Givens
            diagonal, givens = vector(rd[i], m, R_WIDTH)
            rd[i] = compensate(diagonal, KINV, R_WIDTH)
            for j in range(i + 1, 4):
                for part in (0, 1):
                    a, b = rotate(ru[i][j][part], x[j][part], givens, CORDIC_STEPS, R_WIDTH)
                    ru[i][j][part] = compensate(a, KINV, R_WIDTH)
                    x[j][part] = b
            for c in range(8):
                for part in (0, 1):
                    a, b = rotate(q[i][c][part], xq[c][part], givens, Q_STEPS, Q_WIDTH)
                    q[i][c][part] = compensate(a, KINV, Q_WIDTH)
                    xq[c][part] = b

    # Output formatting
    diag = [rounded(rd[i], 8, 0, 32767) if i < layers else 0 for i in range(4)]
    upper = [None] * 6
    for j in range(1, 4):
        for i in range(j):
            if j < layers:
                upper[j * (j - 1) // 2 + i] = {
                    "i": rounded(ru[i][j][0], 8, -32768, 32767),
                    "q": rounded(ru[i][j][1], 8, -32768, 32767)}
            else:
                upper[j * (j - 1) // 2 + i] = {"i": 0, "q": 0}
    qh = [[{"i": rounded(q[i][c][0], 2, -32768, 32767), "q": rounded(q[i][c][1], 2, -32768, 32767)}
           if i < layers and c < ports else {"i": 0, "q": 0}
           for c in range(8)] for i in range(4)]
    return {
        "bank": item["bank"], "group": item["group"], "error": item["error"],
        "r": {"upper": upper, "diag": diag}, "qh": qh,
        "inv_noise": item["inv_noise"], "noise": noise, "perm": perm,
    }
