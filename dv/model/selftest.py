import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

import asd_pack
import float_ref


class Checks:
    def __init__(self, name):
        self.name = name
        self.count = 0
        self.failures = 0

    def check(self, condition, message):
        self.count += 1
        if not condition:
            self.failures += 1
            if self.failures <= 20:
                print(f"FAIL {self.name}: {message}")

    def finish(self):
        if self.failures or self.count == 0:
            print(f"{self.name}: {self.failures} of {self.count} checks failed")
            sys.exit(1)
        print(f"TEST PASSED ({self.count} checks)")


# PACKERS

def random_value(t, rng):
    if isinstance(t, asd_pack.Scalar):
        if t.signed:
            return rng.randint(-(1 << (t.width - 1)), (1 << (t.width - 1)) - 1)
        return rng.getrandbits(t.width)
    if isinstance(t, asd_pack.Array):
        return [random_value(t.elem, rng) for _ in range(t.count)]
    return {name: random_value(field, rng) for name, field in t.fields}


def test_pack(args):
    checks = Checks("model-pack")
    package = asd_pack.package()
    rng = random.Random(args.seed)

    # Round trip
    for record in asd_pack.RECORDS:
        t = package[record]
        for _ in range(200):
            value = random_value(t, rng)
            text = asd_pack.to_hex(t, value)
            checks.check(len(text) == (t.width + 3) // 4, f"{record} hex length")
            checks.check(asd_pack.from_hex(t, text) == value, f"{record} round trip")
            bits = rng.getrandbits(t.width)
            checks.check(asd_pack.pack(t, asd_pack.unpack(t, bits)) == bits, f"{record} bit round trip")

    # Record widths worked out by hand from the package
    widths = {"qr_in_t": 1060, "chan_group_t": 1332, "erasure_t": 32,
              "chan_desc_t": 96, "llr_word_t": 320, "re_slot_t": 31}
    for record, width in widths.items():
        checks.check(package[record].width == width, f"{record} width {package[record].width}")

    # Layout: first member at the MSB, highest array index at the MSB
    qr_in = package["qr_in_t"]
    value = qr_in.zero()
    value["h"][0][0]["i"] = 1
    checks.check(asd_pack.pack(qr_in, value) == 1, "h[0][0].i at bit 0")
    value = qr_in.zero()
    value["h"][0][0]["q"] = 1
    checks.check(asd_pack.pack(qr_in, value) == 1 << 16, "h[0][0].q at bit 16")
    value = qr_in.zero()
    value["h"][0][1]["i"] = 1
    checks.check(asd_pack.pack(qr_in, value) == 1 << 32, "h[0][1] above h[0][0]")
    value = qr_in.zero()
    value["h"][1][0]["i"] = 1
    checks.check(asd_pack.pack(qr_in, value) == 1 << 128, "h[1][0] above the whole of h[0]")
    value = qr_in.zero()
    value["bank"] = 1
    checks.check(asd_pack.pack(qr_in, value) == 1 << (qr_in.width - 1), "bank at the MSB")
    value = qr_in.zero()
    value["h"][7][3]["q"] = -1
    checks.check(asd_pack.pack(qr_in, value) == 0xffff << 1008, "signed field masked")
    checks.check(asd_pack.unpack(qr_in, 0xffff << 1008)["h"][7][3]["q"] == -1, "signed field extended")

    result = package["result_t"]
    value = result.zero()
    value["x_ml"][3][1] = 8
    checks.check(asd_pack.pack(result, value) >> result.offset("x_ml") == 1 << 31, "x_ml[3][1] bit 3 at the top of x_ml")
    checks.finish()


# LAYOUT AGAINST VERILATOR

PROBES = {
    "qr_in_t": [("bank", 1), ("group", 613), ("inv_noise", 0x1234), ("h[5][2].i", -3),
                ("h[0][3].q", 77), ("h[7][0].i", 4096)],
    "chan_group_t": [("group", 5), ("r.upper[4].q", -9), ("r.diag[1]", 300),
                     ("qh[2][6].i", 1000), ("noise", 0xBEEF), ("perm[2]", 3)],
    "job_t": [("seq", 0xCAFE), ("k", 3275), ("level_mods[3]", 2), ("y[1].q", -5),
              ("r.diag[2]", 1234), ("r.upper[0].i", 17), ("bias[3]", 0x80001), ("perm[0]", 2)],
    "pe_start_t": [("job.deadline", 0x80000003), ("job.c0", -0x555555555), ("budget", 256),
                   ("kbest_k", 8)],
    "result_t": [("erasure", 1), ("level_mods[0]", 1), ("x_ml[3][1]", 9), ("x_ml[0][0]", 6),
                 ("diff[31]", 0x800001), ("diff[8]", 0xF00), ("nodes", 100)],
    "llr_word_t": [("last", 1), ("keep", 0xFF), ("data", 0x81 << 8)],
    "erasure_t": [("k", 7), ("reason", 2)],
    "sym_cfg_t": [("layers", 4), ("mods[1]", 3), ("pacing", 0x3A000), ("llr_clip", 127),
                  ("bit_order", 2)],
    "chan_desc_t": [("slot", 19), ("h_base", 0x40000000), ("group_size", 2), ("regularize", 1)],
}


def assign(value, path, item):
    keys = re.findall(r"\w+|\[\d+\]", path)
    keys = [int(key[1:-1]) if key.startswith("[") else key for key in keys]
    for key in keys[:-1]:
        value = value[key]
    value[keys[-1]] = item


def test_layout(args):
    checks = Checks("model-layout")
    root = Path(__file__).resolve().parents[2]
    build = root / "build" / "model" / "layout"
    build.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wall", "--top-module", "tb_model",
               "-f", "dv/unit/model/files.f", "-Mdir", str(build)]
    subprocess.run(command, cwd=root, check=True, stdout=subprocess.DEVNULL)
    output = subprocess.run([str(build / "Vtb_model")], cwd=root, check=True,
                            capture_output=True, text=True).stdout
    printed = dict(line.split() for line in output.splitlines() if line.split()[0] in PROBES)
    package = asd_pack.package()
    for record, assignments in PROBES.items():
        value = package[record].zero()
        for path, item in assignments:
            assign(value, path, item)
        checks.check(record in printed, f"{record} not printed by the probe")
        checks.check(int(printed.get(record, "0"), 16) == asd_pack.pack(package[record], value),
                     f"{record} layout differs from SystemVerilog")
        checks.check(asd_pack.from_hex(package[record], printed.get(record, "0")) == value,
                     f"{record} unpack differs from SystemVerilog")
    checks.finish()


# FLOATING-POINT REFERENCE

def test_maxlog(args):
    checks = Checks("model-maxlog")
    rng = np.random.default_rng(args.seed)
    for case in range(300):
        layers = int(rng.integers(1, 4))
        ports = int(rng.integers(layers, 5))
        mods = [int(rng.integers(0, 2)) for _ in range(layers)]
        if layers == 1:
            mods = [int(rng.integers(0, 4))]
        h = float_ref.random_channel(rng, ports, layers)
        indices = float_ref.random_indices(rng, mods)
        s = np.array([float_ref.constellation(m)[0][i] for m, i in zip(mods, indices)])
        snr = float(rng.uniform(-5, 25))
        sigma = np.sqrt(float_ref.noise_variance(snr, layers) / 2)
        y = h @ s + sigma * (rng.standard_normal(ports) + 1j * rng.standard_normal(ports))

        x_brute, diff_brute, metrics = float_ref.maxlog_brute(h, y, mods)
        x_sts, diff_sts = float_ref.single_tree_search(h, y, mods)
        x_sd, metric_sd, _ = float_ref.sphere_decode(h, y, mods)
        checks.check(np.array_equal(x_brute, x_sts), f"case {case} STS hard decision")
        checks.check(np.allclose(diff_brute, diff_sts, rtol=1e-9, atol=1e-9), f"case {case} STS max-log")
        checks.check(np.array_equal(x_brute, x_sd), f"case {case} sphere decoder")
        q, _ = np.linalg.qr(h)
        outside = np.sum(np.abs(y) ** 2) - np.sum(np.abs(q.conj().T @ y) ** 2)
        checks.check(abs(metric_sd + outside - np.min(metrics)) < 1e-9, f"case {case} sphere decoder metric")

        clip = float(rng.uniform(0.1, 2.0))
        _, diff_clip = float_ref.single_tree_search(h, y, mods, clip)
        checks.check(np.allclose(np.minimum(diff_brute, clip), diff_clip, atol=1e-9), f"case {case} clipped max-log")
        x_enum, diff_enum = float_ref.clipped_maxlog(h, y, mods, clip)
        checks.check(np.array_equal(x_enum, x_brute) and np.allclose(diff_enum, diff_clip, atol=1e-9),
                     f"case {case} enumerated clipped max-log")

        x_batch, flat = float_ref.exhaustive_ml_batch(h[None], y[None], mods)
        checks.check(np.array_equal(x_batch[0], x_brute), f"case {case} batched ML")
        llr = float_ref.maxlog_from_metrics(flat, mods, 1.0)[0]
        sign = np.where(float_ref.candidate_bits(mods)[np.argmin(flat[0])] == 1, 1.0, -1.0)
        checks.check(np.allclose(llr, sign * diff_brute, atol=1e-9), f"case {case} batched max-log")
    checks.finish()


# TOP-LEVEL MODEL

def test_top(args, Checks):
    import json
    import tempfile

    import asd_model

    checks = Checks("model-top")
    root = Path(__file__).resolve().parents[2]
    definition = json.loads((root / "dv" / "tests" / "cases" / "model_smoke.json").read_text())
    model = asd_model.TopModel(definition).run()
    with tempfile.TemporaryDirectory() as directory:
        model.write_case(directory)
        stimulus = (Path(directory) / "stimulus.txt").read_text().splitlines()
        expected = (Path(directory) / "expected.txt").read_text().splitlines()
    strobes = [line.split() for line in stimulus if line.startswith("strobe ")]
    words = [line.split() for line in expected if line.startswith("llr ")]
    checks.check(len(strobes) == 2, "two strobes")

    # Expected cycles, keep and hard decisions from the definition alone
    rows = []
    staged = {"layers": 4, "mods": [3, 3, 3, 3], "latency": 1024, "bit_order": 0}
    for spec, strobe in zip(definition["symbols"], strobes):
        staged.update({key: value for key, value in spec["config"].items() if key in staged})
        for k in range(spec["config"]["re_count"]):
            rows.append((int(strobe[1]) + staged["latency"] + (k * 0x3A000 >> 16), spec["symbol"], k, dict(staged)))
    checks.check(len(words) == len(rows), f"{len(words)} words for {len(rows)} REs")
    sent = {(beat["symbol"], beat["k"]): beat["indices"] for beat in model.beats}
    for word, (cycle, symbol, k, cfg) in zip(words, rows):
        checks.check(int(word[1]) == cycle, f"symbol {symbol} k {k} on cycle {word[1]}, not {cycle}")
        checks.check(int(word[2], 16) == symbol << 12 | k, f"symbol {symbol} k {k} tuser {word[2]}")
        widths = [2 * (cfg["mods"][layer] + 1) for layer in range(cfg["layers"])]
        checks.check(int(word[4], 16) == (1 << sum(widths)) - 1, f"symbol {symbol} k {k} keep {word[4]}")
        data = int(word[5], 16)
        offset = 0
        for layer, width in enumerate(widths):
            bits = width // 2
            side = 1 << bits
            index = sent[(symbol, k)][layer]
            labels = [index // side ^ (index // side >> 1), index % side ^ (index % side >> 1)]
            for axis in (0, 1):
                for bit in range(bits):
                    order = cfg["bit_order"]
                    position = {0: axis * bits + bit, 1: 2 * bit + axis,
                                2: (1 - axis) * bits + bit, 3: 2 * bit + 1 - axis}[order]
                    value = (data >> (8 * (offset + position))) & 0xFF
                    value = value - 256 if value >= 128 else value
                    sent_bit = (labels[axis] >> (bits - 1 - bit)) & 1
                    checks.check(value != 0 and (value > 0) == bool(sent_bit),
                                 f"symbol {symbol} k {k} layer {layer} axis {axis} bit {bit}: LLR {value}")
            offset += width
    for name, value in (("SYMBOLS", 2), ("RES_OUT", len(rows)), ("ERASURES", 0), ("DEADLINE_MISS", 0)):
        checks.check(model.counters[name] == value, f"{name} is {model.counters[name]}")
    checks.finish()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=["pack", "layout", "maxlog", "qr", "search", "collect", "ingest", "top"])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.test == "pack":
        test_pack(args)
    elif args.test == "layout":
        test_layout(args)
    elif args.test == "maxlog":
        test_maxlog(args)
    elif args.test == "top":
        test_top(args, Checks)
    elif args.test == "ingest":
        import selftest_ingest
        selftest_ingest.test_ingest(args, Checks)
    elif args.test == "collect":
        import selftest_collect
        selftest_collect.test_collect(args, Checks)
    elif args.test == "qr":
        import selftest_fixed
        selftest_fixed.test_qr(args, Checks)
    else:
        import selftest_fixed
        selftest_fixed.test_search(args, Checks)


if __name__ == "__main__":
    main()
