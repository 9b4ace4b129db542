"""Test matrices and double-precision inverses for the Hermitian inverter testbench."""
import argparse
from pathlib import Path

import numpy as np

M_W = 24
PAD_ONE = 1 << (M_W - 2)
CASES_PER_CLASS = 150
# The edge classes take fewer, so that every case number fits the 12-bit tone field
EDGE_CASES = 50

# Class, description, residual bound, relative inverse error bound
CLASSES = [
    (0, "random, condition up to 10", 2.0**-14, 2.0**-14),
    (1, "condition 10 to 1e2", 2.0**-12, 2.0**-12),
    (2, "condition 1e2 to 1e3", 2.0**-9, 2.0**-9),
    (3, "condition 1e3 to 1e4", 2.0**-6, 2.0**-6),
    (4, "condition 1e4 to 1e5", 2.0**-3, 2.0**-3),
    (5, "1 stream", 2.0**-16, 2.0**-16),
    (6, "2 streams", 2.0**-12, 2.0**-12),
    (7, "3 streams", 2.0**-12, 2.0**-12),
    (8, "dead antenna, 40 dB", 2.0**-3, 2.0**-3),
    (9, "rank deficient, 40 dB", 2.0**-3, 2.0**-3),
    (10, "H tiny", 2.0**-9, 2.0**-9),
    (11, "H near full scale", 2.0**-9, 2.0**-9),
    (12, "zero P, 1 stream", 0.0, 0.0),
    (13, "rank-1 P, 2 streams, no noise", 0.0, 0.0),
    (14, "P of one LSB per stream, no noise", 2.0**-16, 2.0**-16),
]
# The Gram unit's exponent of an all-zero P, the lowest of the 12-bit range
ZERO_EXP = -2048
SINGULAR_CLASSES = (12, 13)


def crandn(rng, *shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def unitary(rng, n):
    q, r = np.linalg.qr(crandn(rng, n, n))
    return q * (np.diag(r) / np.abs(np.diag(r)))


def p_with_condition(rng, n, kappa):
    lam = np.logspace(0, -np.log10(kappa), n)
    rng.shuffle(lam)
    u = unitary(rng, n)
    return (u * lam) @ u.conj().T


def gram(h, sigma2):
    return h.conj().T @ h + sigma2 * np.eye(h.shape[1])


def scale_in(p):
    """Normalize so that the largest diagonal lies in [2^(M_W-2), 2^(M_W-1))."""
    top = np.max(np.real(np.diag(p)))
    shift = (M_W - 2) - int(np.floor(np.log2(top)))
    ps = p * 2.0**shift
    q = np.round(ps.real) + 1j * np.round(ps.imag)
    return q, -shift


def make_case(rng, cls):
    n = 4
    if cls == 0:
        p = p_with_condition(rng, 4, 10.0 ** rng.uniform(0, 1))
    elif cls in (1, 2, 3, 4):
        p = p_with_condition(rng, 4, 10.0 ** rng.uniform(cls, cls + 1))
    elif cls in (5, 6, 7):
        n = cls - 4
        h = crandn(rng, 4, n) * 1000
        p = gram(h, 1000**2 * n * 10 ** (-rng.uniform(1, 4)))
    elif cls == 8:
        h = crandn(rng, 4, 4) * 1000
        h[rng.integers(4), :] = 0
        p = gram(h, 1000**2 * 4 * 1e-4)
    elif cls == 9:
        h = crandn(rng, 4, 4) * 1000
        a, b = rng.choice(4, 2, replace=False)
        h[:, b] = h[:, a]
        p = gram(h, 1000**2 * 4 * 1e-4)
    elif cls == 12:
        return 1, np.zeros((1, 1), dtype=complex), ZERO_EXP
    elif cls == 13:
        h = np.round(crandn(rng, 4, 1) * 1000)
        p = gram(np.hstack([h, h]), 0.0)
        n = 2
    elif cls == 14:
        n = int(rng.integers(1, 5))
        p = gram(np.eye(4)[:, :n], 0.0)
    elif cls == 10:
        h = np.round(crandn(rng, 4, 4) * 3)
        p = gram(h, 0.25)
    else:
        h = np.round(crandn(rng, 4, 4) * 12000)
        h = np.clip(h.real, -32768, 32767) + 1j * np.clip(h.imag, -32768, 32767)
        p = gram(h, 4e4)
    p = (p + p.conj().T) / 2
    ps, ein = scale_in(p)
    if cls == 10:
        ein -= 8
    if cls == 11:
        ein += 30
    return n, ps, ein


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    lines = []
    for cls, _, res_bound, err_bound in CLASSES:
        for _ in range(EDGE_CASES if cls >= 12 else CASES_PER_CLASS):
            n, ps, ein = make_case(rng, cls)
            full = np.eye(4, dtype=complex) * PAD_ONE
            full[:n, :n] = ps
            # A singular P has the inverse 0 and no condition number
            singular = int(cls in SINGULAR_CLASSES)
            inv = np.zeros((4, 4), dtype=complex)
            if not singular:
                inv[:n, :n] = np.linalg.inv(ps[:n, :n]) * 2.0**-ein
            kappa = np.linalg.cond(ps[:n, :n]) if not singular else 0.0
            fields = [cls, n - 1, ein]
            fields += [int(full[i, i].real) for i in range(4)]
            for i, j in pairs:
                fields += [int(full[i, j].real), int(full[i, j].imag)]
            text = " ".join(str(v) for v in fields)
            gold = [inv[i, i].real for i in range(4)]
            for i, j in pairs:
                gold += [inv[i, j].real, inv[i, j].imag]
            text += " " + " ".join(f"{v:.17e}" for v in gold)
            text += f" {res_bound:.6e} {err_bound:.6e} {kappa:.6e} {singular}"
            lines.append(text)
    (out / "inv_cases.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} cases in {out / 'inv_cases.txt'}")


if __name__ == "__main__":
    main()
