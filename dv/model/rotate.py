E_TAIL = 144

# Constellation factor c and c^2 per modulation, both UQ0.16
FACTOR = (46341, 20724, 10112, 5026)
FACTOR_SQUARED = (32768, 6554, 1560, 386)


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def group_index(k, group_size_code):
    multiplier = (16384, 10923, 5462)[group_size_code]
    return (k * multiplier) >> 16


def rotate_sample(group, sample, layers, ports):
    """y~ per sorted level, Q5.12."""
    y = []
    for level in range(4):
        if level >= layers:
            y.append({"i": 0, "q": 0})
            continue
        acc_i = acc_q = 0
        for port in range(min(ports, 8)):
            qh = group["qh"][level][port]
            s = sample[port]
            acc_i += qh["i"] * s["i"] - qh["q"] * s["q"]
            acc_q += qh["i"] * s["q"] + qh["q"] * s["i"]
        y.append({"i": saturate((acc_i + (1 << 14)) >> 15, 18),
                  "q": saturate((acc_q + (1 << 14)) >> 15, 18)})
    return y


def level_modulations(mods, perm, layers):
    return [mods[perm[level]] if level < layers else 0 for level in range(4)]


def scale_r(r, level_mods, layers):
    def scaled(x, column):
        return saturate((x * FACTOR[level_mods[column]] + (1 << 13)) >> 14, 18)

    diag = [scaled(r["diag"][j], j) if j < layers else 0 for j in range(4)]
    upper = [None] * 6
    for j in range(1, 4):
        for i in range(j):
            entry = r["upper"][j * (j - 1) // 2 + i]
            if j < layers:
                upper[j * (j - 1) // 2 + i] = {"i": scaled(entry["i"], j), "q": scaled(entry["q"], j)}
            else:
                upper[j * (j - 1) // 2 + i] = {"i": 0, "q": 0}
    return {"upper": upper, "diag": diag}


def clip_bias(noise, search_clip, level_mods, layers, regularize):
    clip = noise * search_clip
    if not regularize:
        return clip, [0] * 4
    bias = [(noise * FACTOR_SQUARED[level_mods[level]] + (1 << 11)) >> 12 if level < layers else 0
            for level in range(4)]
    return clip, bias


def leaf_coefficient(r, bias):
    """c0 = rs_00^2 - 256 * bias[0], LSB 2^-24, from the rounded diagonal."""
    return r["diag"][0] ** 2 - 256 * bias[0]


def form_job(group, sample, cfg, regularize, seq, tag, k, deadline):
    """job_t fields for one RE from its store word, samples and symbol configuration."""
    layers, ports = cfg["layers"], cfg["ports"]
    level_mods = level_modulations(cfg["mods"], group["perm"], layers)
    clip, bias = clip_bias(group["noise"], cfg["search_clip"], level_mods, layers, regularize)
    r = scale_r(group["r"], level_mods, layers)
    return {
        "seq": seq, "tag": tag, "k": k, "deadline": deadline & 0xFFFFFFFF,
        "layers": layers, "level_mods": level_mods,
        "y": rotate_sample(group, sample, layers, ports),
        "r": r, "clip": clip, "bias": bias, "c0": leaf_coefficient(r, bias),
        "inv_noise": group["inv_noise"], "perm": list(group["perm"]),
    }


def job_deadline(rotation_slot, latency, input_lead):
    return (rotation_slot + latency - input_lead - E_TAIL) & 0xFFFFFFFF
