#!/usr/bin/env python3
"""Double-precision checks of the QR lane results that the unit testbench dumps."""

import sys

import numpy as np
import scipy.linalg


def parse(path):
    jobs = []
    with open(path) as stream:
        lines = [line.split() for line in stream if line.strip()]
    index = 0
    while index < len(lines):
        words = lines[index]
        if words[0] != "job":
            raise ValueError(f"{path}: line {index + 1}: expected a job, found {words[0]}")
        ports, layers, prb_count = int(words[2]), int(words[3]), int(words[4])
        job = {
            "seq": int(words[1]),
            "ports": ports,
            "layers": layers,
            "sigma_mant": int(words[5]),
            "sigma_exp": int(words[6]),
            "in_range": words[7] == "1",
            "label": words[8],
            "dir": int(words[9]),
            "prbs": [],
        }
        index += 1
        for _ in range(prb_count):
            words = lines[index]
            if words[0] != "prb" or len(words) != 3 + 2 * ports * layers:
                raise ValueError(f"{path}: line {index + 1}: malformed PRB")
            values = np.array([int(v) for v in words[3:]], dtype=float)
            h = (values[0::2] + 1j * values[1::2]).reshape(layers, ports).T
            job["prbs"].append((words[1] == "1", int(words[2]), h))
            index += 1
        words = lines[index]
        if words[0] != "head" or len(words) != 3 + 3 * layers:
            raise ValueError(f"{path}: line {index + 1}: malformed header")
        job["exponent"] = int(words[1])
        job["sigma"] = int(words[2])
        fields = [int(v) for v in words[3:]]
        job["perm"] = fields[0::3]
        job["inv_mant"] = fields[1::3]
        job["inv_exp"] = fields[2::3]
        index += 1
        rows = []
        for kind, count in (("r", layers), ("q", ports)):
            block = []
            for _ in range(count):
                words = lines[index]
                if words[0] != kind or len(words) != 1 + 2 * layers:
                    raise ValueError(f"{path}: line {index + 1}: malformed {kind} row")
                values = np.array([int(v) for v in words[1:]], dtype=float)
                block.append(values[0::2] + 1j * values[1::2])
                index += 1
            rows.append(np.array(block))
        job["r"], job["q"] = rows
        jobs.append(job)
    return jobs


def check(job):
    """Returns a list of failures and the measured error ratios."""
    failures = []
    ports, layers = job["ports"], job["layers"]
    count = len(job["prbs"])
    h = np.zeros((ports, layers), dtype=complex)
    for zero, exponent, values in job["prbs"]:
        if not zero:
            h += (values.conj() if job["dir"] else values) * 2.0**exponent
    h /= count
    sigma = job["sigma_mant"] * 2.0 ** job["sigma_exp"]
    a = np.vstack([h, sigma * np.eye(layers)]) * 2.0 ** -job["exponent"]

    largest = max(np.abs(a.real).max(), np.abs(a.imag).max())
    if largest > 0 and not 0.5 - 2**-21 <= largest <= 1 + 2**-21:
        failures.append(f"largest part of the normalized matrix is {largest}")
    s_hat = job["sigma"] * 2.0**-23
    if abs(s_hat - sigma * 2.0 ** -job["exponent"]) > 2**-22 + 2**-40:
        failures.append(f"sigma {s_hat} against {sigma * 2.0 ** -job['exponent']}")

    perm = job["perm"]
    if sorted(perm) != list(range(layers)):
        failures.append(f"perm {perm} is not a permutation")
        return failures, None
    r = job["r"] * 2.0**-19
    q1 = job["q"] * 2.0**-23
    if np.any(np.tril(r, -1) != 0):
        failures.append("R has entries below the diagonal")
    diagonal = np.diag(r)
    if np.any(diagonal.imag != 0) or np.any(diagonal.real <= 0):
        failures.append(f"R diagonal is not real and positive: {diagonal}")
        return failures, None

    pi = np.zeros((layers, layers))
    for k, column in enumerate(perm):
        pi[column, k] = 1.0
    q2 = s_hat * pi @ scipy.linalg.solve_triangular(r, np.eye(layers), lower=False)
    q = np.vstack([q1, q2])
    r_min = diagonal.real.min()
    orthonormality = np.abs(q.conj().T @ q - np.eye(layers)).max()
    bound_q = 2**-17 + 2**-18 / r_min
    if orthonormality > bound_q:
        failures.append(f"|Q^H Q - I| = {orthonormality:.3g} above {bound_q:.3g}")
    residual = np.abs(a @ pi - q @ r).max()
    if residual > 2**-17:
        failures.append(f"|A Pi - Q R| = {residual:.3g} above {2**-17:.3g}")

    # least-norm pivot at every step, along the returned order
    work = a.copy()
    left = list(range(layers))
    slack = 0.0
    for k, pivot in enumerate(perm):
        norms = {j: float(np.sum(np.abs(work[:, j]) ** 2)) for j in left}
        excess = norms[pivot] - min(norms.values())
        if excess > 2**-14:
            failures.append(f"pivot {k} exceeds the least norm by {excess:.3g}")
        slack = max(slack, excess)
        left.remove(pivot)
        unit = work[:, pivot] / np.sqrt(norms[pivot])
        for j in left:
            work[:, j] -= unit * (unit.conj() @ work[:, j])
    return failures, (orthonormality / bound_q, residual / 2**-17, slack)


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: check_qr.py DUMP...")
    failed = 0
    for path in sys.argv[1:]:
        try:
            jobs = parse(path)
        except (OSError, ValueError, IndexError) as error:
            print(f"FAIL: {path}: {error}")
            failed += 1
            continue
        checked = skipped = bad = 0
        worst = [0.0, 0.0, 0.0]
        for job in jobs:
            if not job["in_range"]:
                skipped += 1
                continue
            failures, ratios = check(job)
            checked += 1
            if failures:
                bad += 1
                for text in failures:
                    print(f"FAIL: {path}: job {job['seq']} ({job['label']}, L={job['layers']}): {text}")
            if ratios:
                worst = [max(w, v) for w, v in zip(worst, ratios)]
        print(f"{path}: {checked} jobs checked, {skipped} outside the noise range not checked, "
              f"{bad} failed; worst Q^H Q error {worst[0]:.3f} of its bound, "
              f"A Pi - Q R {worst[1]:.3f} of its bound, pivot slack {worst[2]:.3g}")
        if checked == 0:
            print(f"FAIL: {path}: no job checked")
            failed += 1
        failed += bad
    if failed:
        print(f"FAIL: {failed} failures")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
