# Open questions on the specification

Each entry names the section, the question, and the assumption the model makes until the
section owner settles it in the specification.

## Channel: when a group counts as on chip

The model does not track the fetch unit cycle by cycle. It bounds when group g of a load is in
the channel store: no earlier than 8g + 150 cycles after the claim (the QR rate and latency), and
no later than 900 + 16(g + 1) + 150 cycles after it (a 256-cycle memory with gaps between beats).
A rotation read between the two bounds cannot be predicted, and the case writer stops with a
message instead of guessing.
