import sys

import asd_model

if __name__ == "__main__":
    if len(sys.argv) != 3:
        print("usage: top_case.py <definition.json> <case directory>", file=sys.stderr)
        sys.exit(2)
    sys.argv = [sys.argv[0], "--scenario", sys.argv[1], "--out", sys.argv[2]]
    sys.exit(asd_model.main())
