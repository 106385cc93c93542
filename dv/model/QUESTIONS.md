# Open questions on the specification

Each entry names the section, the question, and the assumption the model makes until the
section owner settles it in the specification.

## Requirements: conditions of the LLR accuracy figure

"Default-budget LLRs within 2 LSB of clipped floating-point max-log on 95% of bits" names no
SNR, channel or clip. The share of bits that meet it depends strongly on the SNR at 256-QAM,
because at low SNR a budget of 84 nodes leaves many bits without a counter-hypothesis.

Assumption in `accuracy.py`: whole symbols through the top-level model with the register
defaults (4 layers, 8 ports, 256-QAM, search clip 8.0, LLR scale 1.0, clip 127, and the budget
pool of the default timeline), i.i.d. Rayleigh channels per group of 12 REs, and SNRs of 20, 25,
30 and 35 dB pooled. The reference is the exact max-log of the same quantized vector with each
difference clipped to the search clip, from an unconstrained floating-point single-tree search,
on every eighth RE. The figure per SNR is written as well.
