from math import isqrt

CORDIC_STEPS = 16
KINV = 39797
R_WIDTH = 24
Q_WIDTH = 20
ONE = 1 << 18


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

def compensate(value, width):
    return wrap((value * KINV + 32768) >> 16, width)


def vector(x, y, width):
    half, mask = 1 << (width - 1), (1 << width) - 1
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
        if not -half <= x < half:
            x = ((x + half) & mask) - half
        if not -half <= y < half:
            y = ((y + half) & mask) - half
    return x, (flip, directions)


def rotate(a, b, rotation, width):
    half, mask = 1 << (width - 1), (1 << width) - 1
    flip, directions = rotation
    if flip:
        a, b = wrap(-a, width), wrap(-b, width)
    step = 0
    for negative in directions:
        if not negative:
            a, b = a + (b >> step), b - (a >> step)
        else:
            a, b = a - (b >> step), b + (a >> step)
        if not -half <= a < half:
            a = ((a + half) & mask) - half
        if not -half <= b < half:
            b = ((b + half) & mask) - half
        step += 1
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
        xq = [[ONE if (c == row and row < ports) else 0, 0] for c in range(8)]
        for i in range(4):
            if x[i] == [0, 0]:
                continue

            magnitude, phase = vector(x[i][0], x[i][1], R_WIDTH)
            m = compensate(magnitude, R_WIDTH)
            for j in range(i + 1, 4):
                a, b = rotate(x[j][0], x[j][1], phase, R_WIDTH)
                x[j] = [compensate(a, R_WIDTH), compensate(b, R_WIDTH)]
            for c in range(8):
                a, b = rotate(xq[c][0], xq[c][1], phase, Q_WIDTH)
                xq[c] = [compensate(a, Q_WIDTH), compensate(b, Q_WIDTH)]

            diagonal, givens = vector(rd[i], m, R_WIDTH)
            rd[i] = compensate(diagonal, R_WIDTH)
            for j in range(i + 1, 4):
                for part in (0, 1):
                    a, b = rotate(ru[i][j][part], x[j][part], givens, R_WIDTH)
                    ru[i][j][part] = compensate(a, R_WIDTH)
                    x[j][part] = compensate(b, R_WIDTH)
            for c in range(8):
                for part in (0, 1):
                    a, b = rotate(q[i][c][part], xq[c][part], givens, Q_WIDTH)
                    q[i][c][part] = compensate(a, Q_WIDTH)
                    xq[c][part] = compensate(b, Q_WIDTH)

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
    qh = [[{"i": rounded(q[i][c][0], 4, -32768, 32767), "q": rounded(q[i][c][1], 4, -32768, 32767)}
           if i < layers and c < ports else {"i": 0, "q": 0}
           for c in range(8)] for i in range(4)]
    return {
        "bank": item["bank"], "group": item["group"], "error": item["error"],
        "r": {"upper": upper, "diag": diag}, "qh": qh,
        "inv_noise": item["inv_noise"], "noise": noise, "perm": perm,
    }
