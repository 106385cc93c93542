#!/usr/bin/env python3

import copy
import json
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import accuracy  # noqa: E402
from top_definition import definition_errors  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
WORK = ROOT / "build" / "definition_check"

# Stored definitions with one misspelled key: the object that holds it, the key as written and
# the key that was meant
MISSPELLED = {
    "samples_key.json": (["symbols", 0, "samples"], "omitt", "omit"),
    "symbol_key.json": (["symbols", 0], "chanel", "channel"),
    "event_key.json": (["events", 0], "durng", "during"),
    "errors_key.json": (["symbols", 0, "samples", "errors"], "duplicat", "duplicate"),
}


class Checks:
    def __init__(self):
        self.count = 0
        self.failures = []

    def check(self, condition, message):
        self.count += 1
        if not condition:
            self.failures.append(message)


def place_name(path):
    return "definition" + "".join(f"[{step}]" if isinstance(step, int) else f".{step}" for step in path)


def objects(value, path=()):
    """Path of every object in a definition, the definition itself included."""
    if isinstance(value, dict):
        yield list(path)
        for key, item in value.items():
            if key != "model_counts":
                yield from objects(item, (*path, key))
    elif isinstance(value, list):
        for index, item in enumerate(value):
            yield from objects(item, (*path, index))


def at(value, path):
    for step in path:
        value = value[step]
    return value


def project_definitions():
    WORK.mkdir(parents=True, exist_ok=True)
    generated = WORK / "top_ingest_long_run.json"
    status = subprocess.run([sys.executable, "dv/tests/gen_long_runs.py", "ingest", "--out", str(generated)],
                            cwd=ROOT, capture_output=True, text=True).returncode
    paths = sorted((ROOT / "dv" / "tests" / "cases" / "top").glob("*.json")) + sorted(CASES.glob("*.json"))
    definitions = {path.relative_to(ROOT).as_posix(): json.loads(path.read_text()) for path in paths}
    if status == 0:
        definitions["gen_long_runs.py ingest"] = json.loads(generated.read_text())
    definitions["accuracy.py"] = accuracy.definition(4, 8, [3, 3, 3, 3], 20, 1)
    return definitions, status


def main():
    checks = Checks()

    # PROJECT DEFINITIONS
    definitions, status = project_definitions()
    checks.check(status == 0, "gen_long_runs.py ingest failed")
    checks.check(len(definitions) >= 60, f"only {len(definitions)} definitions found")
    for name, definition in definitions.items():
        errors = definition_errors(definition)
        checks.check(not errors, f"{name} is refused: {errors}")

    # EVERY KEY OF EVERY DEFINITION MISSPELLED
    # Each key is renamed at its first place of each kind (list indices left out), because the
    # long-run definition holds about a thousand symbols of the same few shapes.
    renamed = 0
    for name, definition in definitions.items():
        seen = set()
        for path in objects(definition):
            holder = at(definition, path)
            kind = tuple(step for step in path if not isinstance(step, int))
            for key in list(holder):
                if (kind, key) in seen:
                    continue
                seen.add((kind, key))
                original = dict(holder)
                holder[key + "_x"] = holder.pop(key)
                errors = definition_errors(definition)
                holder.clear()
                holder.update(original)
                wanted = f"{place_name(path)}: unknown "
                checks.check(any(error.startswith(wanted) and f"'{key}_x'" in error for error in errors),
                             f"{name}: {key}_x in {place_name(path)} is not refused: {errors}")
                renamed += 1
        checks.check(not definition_errors(definition), f"{name} changed by the renames")
    checks.check(renamed > 1000, f"only {renamed} keys renamed")

    # STORED MISSPELLINGS THROUGH THE RUNNER AND THE CASE WRITER
    for file_name, (path, written, meant) in MISSPELLED.items():
        source = CASES / "definition" / file_name
        definition = json.loads(source.read_text())
        message = f"{place_name(path)}: unknown key '{written}'"
        errors = definition_errors(definition)
        checks.check(len(errors) == 1 and errors[0].startswith(message), f"{file_name}: {errors}")

        corrected = copy.deepcopy(definition)
        holder = at(corrected, path)
        holder[meant] = holder.pop(written)
        checks.check(not definition_errors(corrected), f"{file_name} with {meant} is refused")

        test = f"definition_{source.stem}"
        work = ROOT / "build" / "top" / test
        shutil.rmtree(work, ignore_errors=True)
        run = subprocess.run([sys.executable, "dv/tb/run_top.py", test, "--definition", str(source)],
                             cwd=ROOT, capture_output=True, text=True, timeout=300)
        checks.check(run.returncode == 2, f"{file_name}: run_top.py exits {run.returncode}, not 2")
        checks.check(message in run.stdout and run.stdout.rstrip().endswith("FAIL"),
                     f"{file_name}: run_top.py does not name the key: {run.stdout[-400:]}")
        checks.check(not work.exists(), f"{file_name}: run_top.py went on to the model")

        out = WORK / source.stem
        run = subprocess.run([sys.executable, "dv/model/top_case.py", str(source), str(out)],
                             cwd=ROOT, capture_output=True, text=True, timeout=300)
        checks.check(run.returncode == 2, f"{file_name}: top_case.py exits {run.returncode}, not 2")
        checks.check("refused definition" in run.stderr and message in run.stderr,
                     f"{file_name}: top_case.py does not name the key: {run.stderr[-400:]}")
        checks.check(not (out / "stimulus.txt").exists(), f"{file_name}: top_case.py wrote a case")

    for failure in checks.failures[:20]:
        print(f"FAIL definition keys: {failure}")
    if checks.failures or checks.count == 0:
        print(f"definition keys: {len(checks.failures)} of {checks.count} checks failed")
        return 1
    print(f"TEST PASSED ({checks.count} checks)")
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
