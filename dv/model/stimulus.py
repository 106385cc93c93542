import numpy as np

import asd_pack
import float_ref

INPUT_GAIN = 0.5  # keeps 4-layer samples well inside Q2.13
Q213 = 1 << 13


def quantize(value, scale=Q213, width=16):
    high = (1 << (width - 1)) - 1
    return int(min(high, max(-high - 1, np.round(value * scale))))


def iq(value):
    return {"i": quantize(value.real), "q": quantize(value.imag)}


def noise_power(snr_db, layers):
    """Noise variance per port after the input gain, for an SNR per port of layers / sigma^2."""
    return INPUT_GAIN ** 2 * float_ref.noise_variance(snr_db, layers)


def inv_noise_code(power):
    return int(min(65535, max(1, np.round(16.0 / power))))


def channel_matrix(rng, ports, layers):
    return INPUT_GAIN * float_ref.random_channel(rng, ports, layers)


def qr_item(h, inv_noise, layers, ports, regularize=1, garbage=None, bank=0, group=0, error=0):
    """qr_in_t with h[row][col] from a ports x layers matrix, other entries from garbage."""
    item = asd_pack.package()["qr_in_t"].zero()
    item.update(bank=bank, group=group, layers=layers, ports=ports, regularize=regularize,
                error=error, inv_noise=inv_noise)
    for row in range(8):
        for col in range(4):
            if row < h.shape[0] and col < h.shape[1]:
                item["h"][row][col] = iq(h[row, col])
            elif garbage is not None:
                item["h"][row][col] = iq(garbage[row, col])
    return item


def transmit(rng, h, mods, power):
    """Random symbol indices (re * M + im per layer) and the received vector."""
    indices = float_ref.random_indices(rng, mods)
    symbols = np.array([float_ref.constellation(m)[0][i] for m, i in zip(mods, indices)])
    noise = np.sqrt(power / 2) * (rng.standard_normal(h.shape[0]) + 1j * rng.standard_normal(h.shape[0]))
    return indices, h @ symbols + noise


def sample_vector(y, garbage=None):
    sample = [{"i": 0, "q": 0} for _ in range(8)]
    for port in range(8):
        if port < len(y):
            sample[port] = iq(y[port])
        elif garbage is not None:
            sample[port] = iq(garbage[port])
    return sample
