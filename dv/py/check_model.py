#!/usr/bin/env python3
"""Independent checks of the reference model's dumped cases with NumPy, SciPy and py3gpp."""

import sys

import numpy as np
import scipy.linalg
from py3gpp import nrSymbolModulate

MOD_NAMES = {1: "QPSK", 2: "16QAM", 3: "64QAM", 4: "256QAM"}
MOD_ENERGY = {1: 2, 2: 10, 3: 42, 4: 170}

# accuracy bounds of the QR lane, on the normalized matrix
BOUND_Q_BASE = 2.0 ** -17
BOUND_Q_PER_R = 2.0 ** -18
BOUND_Q_PER_R_WIDE = 2.0 ** -17
WIDE_PORTS = 64
BOUND_R = 2.0 ** -17
BOUND_SORT = 2.0 ** -14
SIGMA_RANGE_LOG2 = (-8, 4)

SINR_LIMIT_DB = 0.1
SINR_RANGE_DB = 30.0

# The order unit zeroes a row with 1 - MSE below 2^-8. Rows within 10 % of that SINR are
# not compared, since rounding may put them on either side.
DEAD_SINR = 2.0 ** -8 / (1 - 2.0 ** -8)
DEAD_MARGIN = 1.1

# Own tolerances, not figures of the specification: float64 against float64, and the
# order unit's 24-bit rows of R^-1 against an exact solve of the same R. Back-substitution
# amplifies each row's rounding by up to the condition number of R, so that tolerance grows
# with it.
FLOAT_SINR_REL = 1e-6
INVERSE_REL = 2.0 ** -12
INVERSE_REL_PER_COND = 2.0 ** -20

CONFIG_NAMES = {8: "implementation", 32: "reference", 64: "wide"}


def parse(path):
    qam = []
    cases = []
    current = None
    with open(path) as handle:
        for lineno, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            key = fields[0]
            if key == "qam":
                qam.append(tuple(int(v) for v in fields[1:]))
            elif key == "case":
                current = {
                    "id": int(fields[1]),
                    "ports": int(fields[2]),
                    "layers": int(fields[3]),
                    "exponent": int(fields[4]),
                    "sigma_hat": int(fields[5]),
                    "sigma": float(fields[6]),
                }
            elif key == "end":
                cases.append(current)
                current = None
            elif current is not None:
                current[key] = [float(v) for v in fields[1:]]
            else:
                raise ValueError(f"{path}:{lineno}: unexpected line")
    if current is not None:
        raise ValueError(f"{path}: case {current['id']} has no end")
    return qam, cases


def complex_matrix(values, rows, cols):
    data = np.array(values, dtype=float)
    if data.size != 2 * rows * cols:
        raise ValueError(f"expected {2 * rows * cols} numbers, got {data.size}")
    return (data[0::2] + 1j * data[1::2]).reshape(rows, cols)


def check_qam(qam):
    failures = 0
    seen = {code: 0 for code in MOD_NAMES}
    for code, bits, re, im in qam:
        qm = 2 * code
        bit_list = np.array([(bits >> i) & 1 for i in range(qm)])
        symbol = nrSymbolModulate(bit_list, MOD_NAMES[code])[0]
        expected = symbol * np.sqrt(MOD_ENERGY[code])
        seen[code] += 1
        if abs(expected - complex(re, im)) > 1e-9:
            print(f"qam {MOD_NAMES[code]} bits {bit_list}: model {re}{im:+d}j, py3gpp {expected:.6f}")
            failures += 1
    for code, count in seen.items():
        if count != 1 << (2 * code):
            print(f"qam {MOD_NAMES[code]}: {count} points dumped")
            failures += 1
    print(f"constellations: {len(qam)} points against py3gpp, {failures} mismatches")
    return failures


def sort_excess(a, perm):
    # Gram-Schmidt in double along the returned order: how far each pivot's norm exceeds
    # the least norm left
    work = a.astype(complex).copy()
    left = list(range(work.shape[1]))
    worst = 0.0
    for p in perm:
        norms = {j: np.vdot(work[:, j], work[:, j]).real for j in left}
        worst = max(worst, norms[p] - min(norms.values()))
        left.remove(p)
        q = work[:, p] / np.sqrt(norms[p])
        for j in left:
            work[:, j] -= np.vdot(q, work[:, j]) * q
    return worst


def check_case(case, worst):
    ports, layers = case["ports"], case["layers"]
    perm = [int(v) for v in case["perm"]]
    codes = [int(v) for v in case["codes"]]
    h = complex_matrix(case["h"], layers, ports).T
    r = complex_matrix(case["r"], layers, layers) * 2.0 ** -19
    q1 = complex_matrix(case["q"], ports, layers) * 2.0 ** -23
    s_hat = case["sigma_hat"] * 2.0 ** -23
    scale = 2.0 ** -case["exponent"]
    problems = []

    # extended normalized matrix in the model's column order
    a_hat = np.vstack([h * scale, s_hat * np.eye(layers)])
    a_perm = a_hat[:, perm]

    h_max = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
    in_range = h_max == 0 or (
        SIGMA_RANGE_LOG2[0] <= np.log2(case["sigma"] / h_max) <= SIGMA_RANGE_LOG2[1])
    worst["in_range"] += in_range

    diag = np.diag(r)
    if np.any(diag.imag != 0) or np.any(diag.real <= 0):
        problems.append("R diagonal not real and positive")
    if np.any(np.tril(r, -1) != 0):
        problems.append("R not upper triangular")

    # against numpy.linalg.qr, with the diagonal made real and positive
    q_np, r_np = np.linalg.qr(a_perm)
    phase = np.diag(r_np) / np.abs(np.diag(r_np))
    q_np = q_np * phase
    r_np = np.conj(phase)[:, None] * r_np
    worst["r_vs_numpy"] = max(worst["r_vs_numpy"], np.max(np.abs(r - r_np)))
    worst["q_vs_numpy"] = max(worst["q_vs_numpy"], np.max(np.abs(q1 - q_np[:ports])))

    # invariants of the specification, Q2 = s Pi R^-1
    r_inv = scipy.linalg.solve_triangular(r, np.eye(layers), lower=False)
    q2 = np.zeros((layers, layers), dtype=complex)
    for k in range(layers):
        q2[perm[k]] = s_hat * r_inv[k]
    q = np.vstack([q1, q2])
    orthogonality = np.max(np.abs(q.conj().T @ q - np.eye(layers)))
    per_r = BOUND_Q_PER_R_WIDE if ports == WIDE_PORTS else BOUND_Q_PER_R
    bound_q = BOUND_Q_BASE + per_r / np.min(diag.real)
    residual = np.max(np.abs(a_perm - q @ r))
    excess = sort_excess(a_hat, perm)
    worst["orthogonality"] = max(worst["orthogonality"], orthogonality / bound_q)
    worst["residual"] = max(worst["residual"], residual)
    worst["sort"] = max(worst["sort"], excess)
    if in_range:
        if orthogonality > bound_q:
            problems.append(f"|Q^H Q - I| {orthogonality:.3g} above its bound {bound_q:.3g}")
        if residual > BOUND_R:
            problems.append(f"|A Pi - Q R| {residual:.3g} above {BOUND_R:.3g}")
        if excess > BOUND_SORT:
            problems.append(f"pivot norm exceeds the least norm by {excess:.3g}")

    # order unit rows of R^-1 against the exact solve of the same R
    tau = complex_matrix(case["tau"], layers, layers)
    tau_exp = case["tauexp"]
    tolerance = INVERSE_REL + INVERSE_REL_PER_COND * np.linalg.cond(r)
    for k in range(layers):
        row = tau[k] * 2.0 ** tau_exp[k]
        error = np.max(np.abs(row - r_inv[k])) / np.max(np.abs(r_inv[k]))
        worst["inverse"] = max(worst["inverse"], error / tolerance)

    # LMMSE SINR in closed form
    gram = h.conj().T @ h + case["sigma"] ** 2 * np.eye(layers)
    mse = case["sigma"] ** 2 * np.real(np.diag(np.linalg.inv(gram)))
    sinr = 1.0 / mse - 1.0
    for k in range(layers):
        model_float = case["sinr_float"][k]
        if abs(model_float - sinr[k]) > FLOAT_SINR_REL * max(1.0, sinr[k]):
            problems.append(f"layer {k}: float SINR {model_float:.9g}, closed form {sinr[k]:.9g}")
        fixed = case["sinr_fixed"][k]
        if sinr[k] < DEAD_SINR / DEAD_MARGIN:
            if fixed != 0:
                problems.append(f"layer {k}: SINR {sinr[k]:.3g} is a dead row but has weight")
        elif DEAD_SINR * DEAD_MARGIN < sinr[k] <= 10 ** (SINR_RANGE_DB / 10):
            error_db = abs(10 * np.log10(fixed / sinr[k])) if fixed > 0 else np.inf
            worst["sinr_db"] = max(worst["sinr_db"], error_db)
            if error_db > SINR_LIMIT_DB:
                problems.append(f"layer {k} ({MOD_NAMES[codes[k]]}): bit-accurate SINR off by {error_db:.3f} dB")

    for text in problems:
        print(f"case {case['id']}: {text}")
    return len(problems)


def main():
    if len(sys.argv) != 2:
        print("usage: check_model.py CASES")
        return 2
    qam, cases = parse(sys.argv[1])
    if not qam or not cases:
        print("no constellation points or no cases in the dump")
        return 1

    failures = check_qam(qam)
    keys = ["r_vs_numpy", "q_vs_numpy", "orthogonality", "residual", "sort", "inverse", "sinr_db",
            "in_range", "jobs"]
    by_ports = {}
    for case in cases:
        worst = by_ports.setdefault(case["ports"], dict.fromkeys(keys, 0.0))
        worst["jobs"] += 1
        failures += check_case(case, worst)

    for ports, worst in sorted(by_ports.items()):
        name = CONFIG_NAMES.get(ports, f"{ports} ports")
        print(f"QR, {name}: {int(worst['jobs'])} jobs, |R - R_numpy| {worst['r_vs_numpy']:.3g}, "
              f"|Q1 - Q1_numpy| {worst['q_vs_numpy']:.3g}")
        print(f"QR, {name}: {int(worst['in_range'])} jobs with sigma in range, |Q^H Q - I| at "
              f"{worst['orthogonality']:.3g} of its bound, |A Pi - Q R| {worst['residual']:.3g} "
              f"(bound {BOUND_R:.3g}), sort excess {worst['sort']:.3g} (bound {BOUND_SORT:.3g})")
        print(f"R^-1, {name}: worst row error at {worst['inverse']:.3g} of its tolerance")
        print(f"SINR, {name}: worst bit-accurate error {worst['sinr_db']:.4f} dB up to "
              f"{SINR_RANGE_DB:g} dB (limit {SINR_LIMIT_DB} dB)")
        if worst["inverse"] > 1.0:
            failures += 1
        if worst["in_range"] == 0:
            print(f"{name}: no job with sigma in range")
            failures += 1

    print("check_model: " + ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
