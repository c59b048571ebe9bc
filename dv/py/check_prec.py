#!/usr/bin/env python3
"""Independent checks of the dumped precoder jobs with NumPy and SciPy."""

import sys

import numpy as np
import scipy.linalg

# Own tolerances, not figures of the specification. The triangular solve is compared on the
# model's own R and Q1, so only the precoder's rounding separates the two. The direct RZF
# also sees the QR lane's rounding, and is compared only where sqrt(alpha) is in range.
SOLVE_REL = 2.0 ** -13
DIRECT_DB = -50.0
ALPHA_RANGE_LOG2 = (-8, 4)
LIMIT_EXCESS = 2.0 ** -10


def parse(path):
    cases = []
    current = None
    with open(path) as handle:
        for lineno, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            key = fields[0]
            if key == "case":
                current = {
                    "id": int(fields[1]),
                    "ports": int(fields[2]),
                    "layers": int(fields[3]),
                    "exponent": int(fields[4]),
                    "sigma_hat": int(fields[5]),
                    "alpha_root": float(fields[6]),
                    "limit": int(fields[7]),
                    "shift": int(fields[8]),
                }
            elif key == "end":
                cases.append(current)
                current = None
            elif current is not None:
                current[key] = [float(v) for v in fields[1:]]
            else:
                raise SystemExit(f"{path}:{lineno}: line outside a case")
    if not cases:
        raise SystemExit(f"{path}: no cases")
    return cases


def complex_matrix(values, rows, cols):
    data = np.array(values).reshape(-1, 2)
    return (data[:, 0] + 1j * data[:, 1]).reshape(rows, cols)


def scale_to_limit(w, codes, limit):
    w = w * ((16 - np.array(codes)) / 16.0)[np.newaxis, :]
    power = np.sum(np.abs(w) ** 2, axis=1)
    p_lim = limit * 2.0 ** -16
    peak = power.max()
    beta = 1.0 if peak <= p_lim else np.sqrt(p_lim / peak)
    return w * beta, beta


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: check_prec.py CASES")
    cases = parse(sys.argv[1])
    worst_solve = 0.0
    worst_direct = -np.inf
    worst_excess = 0.0
    compared_direct = 0
    scaled = 0
    failures = []
    by_ports = {}
    for case in cases:
        ports, layers = case["ports"], case["layers"]
        own = by_ports.setdefault(ports, {"jobs": 0, "solve": 0.0, "direct": -np.inf, "compared": 0})
        own["jobs"] += 1
        perm = [int(v) for v in case["perm"]]
        codes = [int(v) for v in case["codes"]]
        w_fixed = complex_matrix(case["w"], layers, ports).T * 2.0 ** (case["shift"] - 17)
        saturations = [int(v) for v in case["saturations"]]

        # Q1 R^-H on the model's own QR result, as the conjugate of R^-1 Q1^H, columns back
        # in natural order
        r = complex_matrix(case["r"], layers, layers) * 2.0 ** -19
        q1 = complex_matrix(case["q"], ports, layers) * 2.0 ** -23
        x = scipy.linalg.solve_triangular(r, q1.conj().T, lower=False)
        sorted_w = x.conj().T * 2.0 ** -case["exponent"]
        w_solve = np.zeros((ports, layers), dtype=complex)
        for k in range(layers):
            w_solve[:, perm[k]] = sorted_w[:, k]
        w_solve, beta = scale_to_limit(w_solve, codes, case["limit"])
        scaled += beta < 1
        peak = np.abs(w_solve).max()
        if peak > 0:
            error = np.abs(w_fixed - w_solve).max() / peak
            worst_solve = max(worst_solve, error)
            own["solve"] = max(own["solve"], error)
            if error > SOLVE_REL:
                failures.append(f"case {case['id']}: triangular solve differs by {error:.3g} of the peak")

        # RZF straight from H and sqrt(alpha)
        h = complex_matrix(case["h"], layers, ports).T
        h_max = np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))
        ratio = np.log2(case["alpha_root"] / h_max) if h_max > 0 else 0.0
        if ALPHA_RANGE_LOG2[0] <= ratio <= ALPHA_RANGE_LOG2[1] and not any(saturations):
            gram = h.conj().T @ h + case["alpha_root"] ** 2 * np.eye(layers)
            w_direct = np.linalg.solve(gram.T, h.T).T
            w_direct, _ = scale_to_limit(w_direct, codes, case["limit"])
            energy = np.sum(np.abs(w_direct) ** 2)
            error = np.sum(np.abs(w_fixed - w_direct) ** 2)
            db = 10 * np.log10(error / energy) if energy > 0 else (0.0 if error > 0 else -np.inf)
            worst_direct = max(worst_direct, db)
            compared_direct += 1
            own["direct"] = max(own["direct"], db)
            own["compared"] += 1
            if db > DIRECT_DB:
                failures.append(f"case {case['id']}: {db:.1f} dB from the direct RZF")

        # no port above the limit by more than the coefficients' rounding
        power = np.sum(np.abs(w_fixed) ** 2, axis=1)
        p_lim = case["limit"] * 2.0 ** -16
        if p_lim > 0:
            excess = power.max() / p_lim - 1
            worst_excess = max(worst_excess, excess)
            if excess > LIMIT_EXCESS:
                failures.append(f"case {case['id']}: strongest port {excess:.3g} above the limit")

    print(f"precoder: {len(cases)} jobs, {scaled} scaled by beta, triangular solve within {worst_solve:.3g} "
          f"of the peak (tolerance {SOLVE_REL:.3g})")
    print(f"precoder: {compared_direct} jobs with sqrt(alpha) in range, worst {worst_direct:.1f} dB from "
          f"the direct RZF (tolerance {DIRECT_DB:.0f} dB), strongest port {worst_excess:.3g} above the limit")
    for ports, own in sorted(by_ports.items()):
        print(f"precoder, {ports} ports: {own['jobs']} jobs, triangular solve within {own['solve']:.3g} of the "
              f"peak, {own['compared']} compared with the direct RZF, worst {own['direct']:.1f} dB")
        if own["compared"] == 0:
            failures.append(f"{ports} ports: no job with sqrt(alpha) in range")
    for line in failures[:20]:
        print("  " + line)
    if failures or compared_direct == 0 or scaled == 0 or scaled == len(cases):
        print("check_prec: FAIL")
        return 1
    print("check_prec: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
