LLR_LATENCY = 4


def bit_position(order, axis, bit, bits):
    if order == 0:
        return axis * bits + bit
    if order == 1:
        return 2 * bit + axis
    if order == 2:
        return (1 - axis) * bits + bit
    return 2 * bit + (1 - axis)


def layer_offsets(layer_bits):
    """Byte offset of each original layer and the used byte count."""
    offsets, total = [], 0
    for bits in layer_bits:
        offsets.append(total)
        total += 2 * bits
    return offsets, total


def keep_mask(used):
    return (1 << used) - 1


def erasure_keep(layers, mods):
    """keep of an erasure word from the symbol configuration (original layers)."""
    return keep_mask(sum(2 * (mods[layer] + 1) for layer in range(layers)))


def llr_word(result, cfg):
    """llr_word_t fields for one result_t, with the symbol configuration of its tag."""
    layers = result["layers"]
    mods = result["level_mods"]
    perm = result["perm"]
    gain = result["inv_noise"] * cfg["llr_scale"]

    # Layer of each original index
    level_of = {}
    for level in range(layers):
        level_of[perm[level]] = level
    original_bits = [mods[level_of[layer]] + 1 if layer in level_of else 0 for layer in range(layers)]
    offsets, used = layer_offsets(original_bits)

    data = [0] * 32
    for level in range(layers):
        bits = mods[level] + 1
        layer = perm[level]
        for axis in (0, 1):
            label = result["x_ml"][level][axis] ^ (result["x_ml"][level][axis] >> 1)
            for bit in range(bits):
                difference = result["diff"][level * 8 + axis * 4 + bit]
                magnitude = min((difference * gain + (1 << 23)) >> 24, cfg["llr_clip"])
                hard = (label >> (bits - 1 - bit)) & 1
                llr = magnitude if hard else -magnitude
                if result["erasure"]:
                    llr = 0
                data[offsets[layer] + bit_position(cfg["bit_order"], axis, bit, bits)] = llr & 0xFF

    packed = 0
    for index in range(31, -1, -1):
        packed = (packed << 8) | data[index]
    return {
        "seq": result["seq"], "tag": result["tag"], "k": result["k"],
        "erasure": result["erasure"], "last": int(result["k"] == cfg["re_count"] - 1),
        "keep": keep_mask(used), "data": packed,
    }
