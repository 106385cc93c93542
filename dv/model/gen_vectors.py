import argparse
import sys

import numpy as np

import asd_pack
import float_ref
import llr
import qr
import rotate
import search
import stimulus

PACKAGE = asd_pack.package()


def hex_of(record, value):
    return asd_pack.to_hex(PACKAGE[record], value)


def random_mods(rng, count=4):
    return [int(rng.integers(0, 4)) for _ in range(count)]


def random_counts(rng):
    layers = int(rng.integers(1, 5))
    ports = int(rng.integers(max(2, layers), 9))
    return layers, ports


def snr_db(rng):
    return float(rng.choice([5.0, 10.0, 15.0, 20.0, 25.0, 30.0, 35.0]))


# QR CASES

def qr_case(rng, index):
    kind = index % 8
    layers, ports = random_counts(rng)
    garbage = stimulus.channel_matrix(rng, 8, 4) * 2
    h = stimulus.channel_matrix(rng, ports, layers)
    inv_noise = stimulus.inv_noise_code(stimulus.noise_power(snr_db(rng), layers))
    regularize = int(rng.integers(0, 2))
    if kind == 1:
        h[:, int(rng.integers(0, layers))] = 0
    elif kind == 2:
        layers = max(layers, 2)
        ports = max(ports, layers)
        h = stimulus.channel_matrix(rng, ports, layers)
        h[:, int(rng.integers(0, layers))] = 0
        regularize = 0
    elif kind == 3:
        layers = max(layers, 2)
        ports = max(ports, layers)
        h = stimulus.channel_matrix(rng, ports, layers)
        h[:, 1] = h[:, 0]
        regularize = 0
    elif kind == 4:
        inv_noise = int(rng.choice([0, 1, 16, 65534, 65535]))
    elif kind == 5:
        h = (rng.choice([-1.0, 1.0], (ports, layers)) + 1j * rng.choice([-1.0, 1.0], (ports, layers))) * 3.9999
    elif kind == 6:
        layers = int(rng.choice([0, 5, 7]))
        ports = int(rng.choice([0, 1, 9, 15]))
        h = stimulus.channel_matrix(rng, min(ports, 8), min(layers, 4))
    elif kind == 7:
        # Zero entries make rows skip a level, and one-LSB entries compensate to zero
        weak = int(rng.integers(0, layers)) if layers else 0
        h[:, weak] *= 0.2
        rows = rng.permutation(ports)[:int(rng.integers(1, ports + 1))]
        h[rows, weak] = rng.choice([0.0, 1 / 8192, -1j / 8192], len(rows))
    item = stimulus.qr_item(h, inv_noise, layers, ports, regularize, garbage,
                            bank=int(rng.integers(0, 2)), group=int(rng.integers(0, 819)),
                            error=int(rng.random() < 0.1))
    return item


def generate_qr(rng, count, out):
    out.write("# written by dv/model/gen_vectors.py qr: qr_in_t chan_group_t\n")
    for index in range(count):
        item = qr_case(rng, index)
        out.write(f"{hex_of('qr_in_t', item)} {hex_of('chan_group_t', qr.sorted_qr(item))}\n")


# ROTATION CASES

def stored_group(rng, layers, ports, mods):
    """A channel-store word from the QR of a random channel, as the store returns it."""
    h = stimulus.channel_matrix(rng, ports, layers)
    inv_noise = stimulus.inv_noise_code(stimulus.noise_power(snr_db(rng), layers))
    item = stimulus.qr_item(h, inv_noise, layers, ports, 1, stimulus.channel_matrix(rng, 8, 4))
    group = qr.sorted_qr(item)
    group.update(bank=0, group=0, error=0)
    return group, h, inv_noise


def random_group(rng):
    group = PACKAGE["chan_group_t"].zero()
    for level in range(4):
        group["r"]["diag"][level] = int(rng.integers(0, 32768))
        for port in range(8):
            group["qh"][level][port] = {"i": int(rng.integers(-32768, 32768)), "q": int(rng.integers(-32768, 32768))}
    for index in range(6):
        group["r"]["upper"][index] = {"i": int(rng.integers(-32768, 32768)), "q": int(rng.integers(-32768, 32768))}
    group["inv_noise"] = int(rng.integers(0, 65536))
    group["noise"] = int(rng.choice([0, 65535, int(rng.integers(0, 65536))]))
    group["perm"] = [int(p) for p in rng.permutation(4)]
    return group


def generate_rotate(rng, count, out):
    out.write("# written by dv/model/gen_vectors.py rotate: rot layers ports mods search_clip regularize"
              " group sample y r clip bias c0 level_mods\n")
    for index in range(count):
        layers, ports = random_counts(rng)
        mods = random_mods(rng)
        search_clip = int(rng.integers(0, 256))
        regularize = int(rng.integers(0, 2))
        if index % 3 == 0:
            group = random_group(rng)
            sample = [{"i": int(rng.choice([-32768, 32767, int(rng.integers(-32768, 32768))])),
                       "q": int(rng.choice([-32768, 32767, int(rng.integers(-32768, 32768))]))}
                      for _ in range(8)]
        else:
            group, h, inv_noise = stored_group(rng, layers, ports, mods)
            _, y = stimulus.transmit(rng, h[:, :layers], mods[:layers], 16.0 / max(inv_noise, 1))
            sample = stimulus.sample_vector(y, stimulus.channel_matrix(rng, 8, 1)[:, 0] * 4)
        cfg = {"layers": layers, "ports": ports, "mods": mods, "search_clip": search_clip}
        job = rotate.form_job(group, sample, cfg, regularize, 0, 0, 0, 0)
        fields = ["rot", str(layers), str(ports), mods_hex_of(mods), format(search_clip, "02x"), str(regularize),
                  hex_of("chan_group_t", group),
                  asd_pack.to_hex(asd_pack.Array(PACKAGE["iq_t"], 8), sample),
                  asd_pack.to_hex(asd_pack.Array(PACKAGE["yt_t"], 4), job["y"]),
                  hex_of("rs_tri_t", job["r"]),
                  asd_pack.to_hex(asd_pack.Scalar(26), job["clip"]),
                  asd_pack.to_hex(asd_pack.Array(asd_pack.Scalar(20), 4), job["bias"]),
                  asd_pack.to_hex(asd_pack.Scalar(asd_pack.param("C0_W"), True), job["c0"]),
                  mods_hex_of(job["level_mods"])]
        out.write(" ".join(fields) + "\n")


def mods_hex_of(mods):
    return asd_pack.to_hex(asd_pack.Array(asd_pack.Scalar(2), 4), mods)


# SEARCH CASES

def realistic_job(rng, layers=None, ports=None, mods=None, snr=None, search_clip=None):
    if layers is None:
        layers, ports = random_counts(rng)
    mods = mods if mods is not None else random_mods(rng)
    snr = snr if snr is not None else snr_db(rng)
    power = stimulus.noise_power(snr, layers)
    inv_noise = stimulus.inv_noise_code(power)
    h = stimulus.channel_matrix(rng, ports, layers)
    item = stimulus.qr_item(h, inv_noise, layers, ports, 1)
    group = qr.sorted_qr(item)
    indices, y = stimulus.transmit(rng, h, mods[:layers], power)
    sample = stimulus.sample_vector(y)
    cfg = {"layers": layers, "ports": ports, "mods": mods,
           "search_clip": search_clip if search_clip is not None else int(rng.choice([0x10, 0x40, 0x80, 0xff]))}
    job = rotate.form_job(group, sample, cfg, 1, int(rng.integers(0, 65536)), int(rng.integers(0, 4)),
                          int(rng.integers(0, 3276)), int(rng.integers(0, 1 << 32)))
    return job, {"indices": indices, "group": group, "h": h, "y": y, "mods": mods[:layers]}


def raw_job(rng):
    job = PACKAGE["job_t"].zero()
    layers = int(rng.integers(1, 5))
    job.update(seq=int(rng.integers(0, 65536)), tag=int(rng.integers(0, 4)), k=int(rng.integers(0, 4096)),
               deadline=int(rng.integers(0, 1 << 32)), layers=layers, inv_noise=int(rng.integers(0, 65536)))
    job["level_mods"] = random_mods(rng)
    scale = int(rng.choice([1 << 4, 1 << 10, 1 << 14, 1 << 17]))
    for level in range(4):
        job["y"][level] = {"i": int(rng.integers(-scale, scale)), "q": int(rng.integers(-scale, scale))}
        job["r"]["diag"][level] = int(rng.choice([0, -int(rng.integers(1, scale)), int(rng.integers(-scale, scale))]))
    for index in range(6):
        job["r"]["upper"][index] = {"i": int(rng.integers(-scale, scale)), "q": int(rng.integers(-scale, scale))}
    job["clip"] = int(rng.integers(0, 1 << 26))
    job["bias"] = [int(rng.integers(0, 1 << 12)) for _ in range(4)]
    job["c0"] = job["r"]["diag"][0] ** 2 - 256 * job["bias"][0]
    job["perm"] = [int(p) for p in rng.permutation(4)]
    return job


def search_start(rng, job, mode=None, budget=None):
    mode = mode if mode is not None else int(rng.random() < 0.4)
    kbest = int(rng.integers(1, 9))
    need = max(1, job["layers"] - 1) * (kbest if mode else 1)
    if budget is None:
        budget = int(rng.choice([1, need, need, need + 1, need + 3, 16, 84, 160, 256]))
    budget = max(1, min(256, budget))
    return {"job": job, "budget": budget, "search_mode": mode, "kbest_k": kbest}


def set_level0(job, diag=None, zero_row=False):
    """New R_00 or a zero row of level 0, with c0 formed again as the rotation unit does."""
    if zero_row:
        job["y"][0] = {"i": 0, "q": 0}
        for column in range(1, 4):
            job["r"]["upper"][column * (column - 1) // 2] = {"i": 0, "q": 0}
        diag = 0
    if diag is not None:
        job["r"]["diag"][0] = diag
    job["c0"] = rotate.leaf_coefficient(job["r"], job["bias"])
    return job


def cut_in_completion(run):
    """The budget ended a run on a completion visit whose path would have gone on."""
    if not run.completion or run.nodes != run.budget:
        return False
    _, last = run.completion[-1]
    return last is run.visits[-1] and last.level > 1 and last.omega <= last.radius


def completion_start(rng, job):
    start = search_start(rng, job)
    need = max(1, job["layers"] - 1) * (start["kbest_k"] if start["search_mode"] else 1)

    # Cuts at the visits of the full run that a completion path goes on from. A depth-first
    # walk keeps its order under a smaller budget, and a K-best walk mostly does.
    run = search.Search(dict(start, budget=256)).run()
    number = {id(visit): position + 1 for position, visit in enumerate(run.visits)}
    cuts = [number[id(visit)] for _, visit in run.completion
            if visit.level > 1 and visit.omega <= visit.radius and number[id(visit)] >= need]
    for budget in list(rng.permutation(cuts)) + list(rng.permutation(np.arange(need, 257))[:20]):
        trial = dict(start, budget=int(budget))
        if cut_in_completion(search.Search(trial).run()):
            return trial
    return start


def search_case(rng, index):
    kind = index % 8
    if kind == 0:
        job, _ = realistic_job(rng)
    elif kind == 1:
        # Low SNR and a weak level 0 leave c0 at or below zero
        job, _ = realistic_job(rng, snr=float(rng.choice([5.0, 10.0, 15.0])))
        root = int(np.sqrt(256 * job["bias"][0]))
        set_level0(job, diag=int(rng.integers(-root, root + 1)))
    elif kind == 2:
        job, _ = realistic_job(rng)
        if rng.random() < 0.5:
            job["bias"] = [0] * 4
        set_level0(job, zero_row=True)
    elif kind == 3:
        job, _ = realistic_job(rng)
        set_level0(job, diag=-job["r"]["diag"][0])
    elif kind == 4:
        job, _ = realistic_job(rng, 1, int(rng.integers(2, 9)))
    elif kind == 5:
        job = raw_job(rng)
    elif kind == 6:
        # A wide clip and a low SNR keep the completion paths going below their first visit
        job, _ = realistic_job(rng, int(rng.integers(3, 5)), 8, snr=float(rng.choice([5.0, 10.0, 15.0])),
                               search_clip=0xff)
        return completion_start(rng, job)
    else:
        job, _ = realistic_job(rng)
        return search_start(rng, job, budget=int(rng.choice([84, 84, 100, 160, 256])))
    return search_start(rng, job)


# SEARCH CORNER CASES
# Field values at the ends of their formats, exact ties and saturation, for
# ``--case corner``. c0 is always formed from R_00 and beta_0 as the rotation
# unit forms it, so the jobs stay legal.

Y_MIN, Y_MAX = -(1 << 17), (1 << 17) - 1
BIAS_MAX = (1 << 20) - 1
CLIP_MAX = (1 << 26) - 1


def pick(rng, ends, low, high):
    """One of the given end values, or a random value in [low, high]."""
    choice = int(rng.integers(0, len(ends) + 1))
    return int(ends[choice]) if choice < len(ends) else int(rng.integers(low, high + 1))


def corner_job(rng, layers=None):
    job = PACKAGE["job_t"].zero()
    job.update(seq=int(rng.integers(0, 65536)), tag=int(rng.integers(0, 4)), k=int(rng.integers(0, 4096)),
               layers=layers or int(rng.integers(1, 5)), inv_noise=int(rng.integers(0, 65536)))
    job["level_mods"] = random_mods(rng)
    job["perm"] = [int(p) for p in rng.permutation(4)]
    return job


def legal_c0(job):
    for level in range(job["layers"], 4):
        job["bias"][level] = 0
    job["c0"] = rotate.leaf_coefficient(job["r"], job["bias"])
    return job


def wide_job(rng):
    job = corner_job(rng)
    if rng.random() < 0.5:
        job["level_mods"] = [3] * 4
    ends = [Y_MIN, Y_MAX, Y_MIN + 1, -Y_MAX // 2]
    for level in range(4):
        job["y"][level] = {"i": pick(rng, ends, Y_MIN, Y_MAX), "q": pick(rng, ends, Y_MIN, Y_MAX)}
        job["r"]["diag"][level] = pick(rng, [Y_MIN, Y_MAX, 0, 1, -1], Y_MIN, Y_MAX)
    for index in range(6):
        job["r"]["upper"][index] = {"i": pick(rng, ends, Y_MIN, Y_MAX), "q": pick(rng, ends, Y_MIN, Y_MAX)}
    job["bias"] = [pick(rng, [0, BIAS_MAX, 1], 0, BIAS_MAX) for _ in range(4)]
    job["clip"] = pick(rng, [0, 1, CLIP_MAX, CLIP_MAX - 1], 0, CLIP_MAX)
    return legal_c0(job)


def tie_job(rng):
    # Samples on multiples of R_ii put u on slicer boundaries and leaf-set midpoints
    job = corner_job(rng)
    scale = int(rng.choice([1, 2, 3, 16, 256]))
    for level in range(4):
        diag = int(rng.integers(-3, 4)) * scale
        job["r"]["diag"][level] = diag
        job["y"][level] = {"i": diag * int(rng.integers(-16, 17)) + int(rng.choice([0, 0, 1, -1])),
                           "q": diag * int(rng.integers(-16, 17)) + int(rng.choice([0, 0, 1, -1]))}
    for index in range(6):
        job["r"]["upper"][index] = {"i": int(rng.integers(-2, 3)) * scale, "q": int(rng.integers(-2, 3)) * scale}
    job["bias"] = [int(rng.choice([0, 0, 1, 2, scale * scale // 256 + 1])) for _ in range(4)]
    job["clip"] = int(rng.choice([0, 1, 2, 5, 100, 1 << 16]))
    return legal_c0(job)


def saturated_job(rng):
    job = corner_job(rng)
    for level in range(4):
        job["r"]["diag"][level] = int(rng.choice([0, 1, -1, 2, int(rng.integers(-64, 64))]))
        job["y"][level] = {"i": pick(rng, [Y_MIN, Y_MAX], Y_MIN, Y_MAX), "q": pick(rng, [Y_MIN, Y_MAX], Y_MIN, Y_MAX)}
    for index in range(6):
        job["r"]["upper"][index] = {"i": int(rng.integers(Y_MIN, Y_MAX + 1)), "q": int(rng.integers(Y_MIN, Y_MAX + 1))}
    job["bias"] = [int(rng.choice([0, 0, int(rng.integers(0, 1 << 8))])) for _ in range(4)]
    job["clip"] = pick(rng, [0, CLIP_MAX, 1 << 20], 0, CLIP_MAX)
    return legal_c0(job)


def negative_job(rng):
    # A large bias with small residuals drives every metric far below zero
    job = corner_job(rng)
    for level in range(4):
        job["r"]["diag"][level] = int(rng.integers(1, 1 << 14)) * int(rng.choice([1, -1]))
        job["y"][level] = {"i": int(rng.integers(-1 << 16, 1 << 16)), "q": int(rng.integers(-1 << 16, 1 << 16))}
    for index in range(6):
        job["r"]["upper"][index] = {"i": int(rng.integers(-1 << 14, 1 << 14)), "q": int(rng.integers(-1 << 14, 1 << 14))}
    job["bias"] = [pick(rng, [BIAS_MAX, BIAS_MAX - 1, 1 << 19], 1 << 16, BIAS_MAX) for _ in range(4)]
    job["clip"] = pick(rng, [CLIP_MAX, 1 << 25], 0, CLIP_MAX)
    return legal_c0(job)


def widest_b0_job(rng):
    # Levels 1 to 3 slice to corner points of 256-QAM, and full-scale R_0j add up in b_0
    job = corner_job(rng, 4)
    job["level_mods"] = [int(rng.integers(0, 4)), 3, 3, 3]
    sign_re, sign_im = rng.choice([Y_MIN, Y_MAX], 2)
    for level in range(1, 4):
        job["r"]["diag"][level] = int(rng.choice([1, 2, 64]))
        job["y"][level] = {"i": int(sign_re), "q": int(sign_im)}
    for column in range(1, 4):
        for row in range(column):
            entry = {"i": int(rng.choice([Y_MIN, Y_MAX])), "q": int(rng.choice([Y_MIN, Y_MAX]))}
            job["r"]["upper"][column * (column - 1) // 2 + row] = entry if row == 0 else {"i": 0, "q": 0}
    job["y"][0] = {"i": int(rng.choice([Y_MIN, Y_MAX])), "q": int(rng.choice([Y_MIN, Y_MAX]))}
    job["r"]["diag"][0] = int(rng.choice([Y_MIN, Y_MAX, 1, -1, 0]))
    job["bias"] = [int(rng.choice([0, BIAS_MAX])) for _ in range(4)]
    job["clip"] = pick(rng, [0, CLIP_MAX], 0, CLIP_MAX)
    return legal_c0(job)


CORNER_JOBS = [wide_job, tie_job, saturated_job, negative_job, widest_b0_job]


def corner_case(rng, index):
    job = CORNER_JOBS[index % len(CORNER_JOBS)](rng)
    mode = int(rng.random() < 0.4)
    kbest = int(rng.integers(1, 9))
    need = max(1, job["layers"] - 1) * (kbest if mode else 1)
    budget = int(rng.choice([1, 2, 3, need, need + 1, 16, 84, 256, int(rng.integers(1, 257))]))
    return {"job": job, "budget": max(1, min(256, budget)), "search_mode": mode, "kbest_k": kbest}


def sweep_starts(rng, count):
    """Every budget from 1 to one past the unlimited node count, job after job."""
    written = 0
    while written < count:
        if rng.random() < 0.5:
            job, _ = realistic_job(rng, int(rng.integers(2, 5)), 8, snr=float(rng.choice([5.0, 10.0, 15.0, 25.0])),
                                   search_clip=int(rng.choice([0x10, 0xff])))
        else:
            job = CORNER_JOBS[int(rng.integers(0, len(CORNER_JOBS)))](rng)
        start = {"job": job, "budget": 256, "search_mode": int(rng.random() < 0.5),
                 "kbest_k": int(rng.integers(1, 9))}
        nodes = search.Search(start).run().nodes
        for budget in range(1, min(256, nodes + 1) + 1):
            if written == count:
                return
            yield dict(start, budget=budget)
            written += 1


def generate_search(rng, count, out, case="random"):
    out.write(f"# written by dv/model/gen_vectors.py search --case {case}: pe_start_t result_t cycles\n")
    if case == "sweep":
        starts = sweep_starts(rng, count)
    elif case == "corner":
        starts = (corner_case(rng, index) for index in range(count))
    else:
        starts = (search_case(rng, index) for index in range(count))
    for start in starts:
        result, cycles, _ = search.run_search(start)
        out.write(f"{hex_of('pe_start_t', start)} {hex_of('result_t', result)} {cycles}\n")


# LLR CASES

def generate_llr(rng, count, out):
    out.write("# written by dv/model/gen_vectors.py llr: result_t llr_scale llr_clip bit_order re_count llr_word_t\n")
    for index in range(count):
        layers = int(rng.integers(1, 5))
        result = PACKAGE["result_t"].zero()
        result.update(seq=int(rng.integers(0, 65536)), tag=int(rng.integers(0, 4)),
                      k=int(rng.integers(0, 3276)), erasure=int(rng.random() < 0.1), layers=layers,
                      nodes=int(rng.integers(1, 257)),
                      inv_noise=int(rng.choice([0, 1, 0xFFFF, int(rng.integers(0, 65536))])))
        mods = [index % 4] * 4 if index % 5 == 0 else random_mods(rng)
        result["level_mods"] = [m if level < layers else 0 for level, m in enumerate(mods)]
        result["perm"] = [int(p) for p in rng.permutation(layers)] + list(range(layers, 4))
        for level in range(layers):
            points = 1 << (result["level_mods"][level] + 1)
            result["x_ml"][level] = [int(rng.integers(0, points)), int(rng.integers(0, points))]
            for axis in (0, 1):
                for bit in range(result["level_mods"][level] + 1):
                    result["diff"][level * 8 + axis * 4 + bit] = int(rng.choice(
                        [0, (1 << 24) - 1, int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 24))]))
        cfg = {"layers": layers, "re_count": int(rng.choice([result["k"] + 1, 3276, int(rng.integers(1, 3277))])),
               "llr_scale": int(rng.choice([0x01, 0x10, 0xFF, int(rng.integers(0, 256))])),
               "llr_clip": int(rng.choice([0, 1, 127, int(rng.integers(0, 128))])),
               "bit_order": index % 4}
        word = llr.llr_word(result, cfg)
        out.write(f"{hex_of('result_t', result)} {cfg['llr_scale']:02x} {cfg['llr_clip']} {cfg['bit_order']} "
                  f"{cfg['re_count']} {hex_of('llr_word_t', word)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["qr", "rotate", "search", "llr", "dispatch"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--case", default="random",
                        choices=["random", "easy_hard", "tight", "flush", "abort", "abort_ready", "nocarry", "need",
                                 "expire", "credit_leave", "credit_clear", "first_after_clear", "mode_change",
                                 "carry_toggle", "abort_full", "flush_inflight", "n1", "nmax", "cut", "cut_tags",
                                 "cut_edge", "corner", "sweep"])
    parser.add_argument("--out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = open(args.out, "w") if args.out else sys.stdout
    generators = {"qr": generate_qr, "rotate": generate_rotate, "llr": generate_llr}
    if args.kind == "dispatch":
        import schedule
        schedule.generate_dispatch(rng, args.case, out)
    elif args.kind == "search":
        generate_search(rng, args.count, out, args.case)
    else:
        generators[args.kind](rng, args.count, out)
    if args.out:
        out.close()


if __name__ == "__main__":
    main()
