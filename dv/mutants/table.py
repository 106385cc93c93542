import sys

FIELDS = ["id", "unit", "file", "line", "kind", "test", "old", "new", "result"]
HEADER = """\
# Deliberate test bugs. Each row is applied to a copy of rtl/ in build/mutants/<id>/, never to
# the design, and its test is run against that copy (make mutants). Rows are added by
# dv/mutants/draw.py and leave only when the mutant does not build or its line is gone.
# The result is killed, survived, equivalent (with the eqy or mcy run) or waived: <reason>.
""" + "\t".join(FIELDS) + "\n"


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        values = line.split("\t")
        if len(values) != len(FIELDS):
            sys.exit(f"{path}:{number}: expected {len(FIELDS)} tab-separated fields, got {len(values)}")
        rows.append(dict(zip(FIELDS, values)))
    return rows


def write_row(stream, row):
    stream.write("\t".join(str(row[field]) for field in FIELDS) + "\n")
