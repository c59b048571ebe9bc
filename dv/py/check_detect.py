#!/usr/bin/env python3
"""Independent checks of the model's decision-feedback and Chase weights and detection."""

import functools
import itertools
import os
import sys

import numpy as np

MOD_ENERGY = {1: 2, 2: 10, 3: 42, 4: 170}
MOD_NAMES = {1: "QPSK", 2: "16QAM", 3: "64QAM", 4: "256QAM"}

# list gains of the list layer, by modulation and list size 1 to 8
LIST_GAIN = {
    1: [1, 2, 4, np.inf, np.inf, np.inf, np.inf, np.inf],
    2: [1, 2, 4, 4, 4, 4, 4, 8],
    3: [1, 2, 4, 4, 4, 4, 4, 8],
    4: [1, 2, 4, 4, 4, 4, 4, 8],
}

# least 1 - MSE of the unbiasing factor
UNBIAS_FLOOR = 2.0 ** -8

# combiner output z: 19-bit parts with 12 fraction bits, so one grid unit is 4096; 24-bit pre-clip LLRs
Z_HIGH = (1 << 18) - 1
Z_LOW = -(1 << 18)
GRID = 4096
PRE_CLIP_HIGH = (1 << 23) - 1
PRE_CLIP_LOW = -(1 << 23)

# own tolerances: float64 against float64, and the bit-accurate weights against a float solve
REL = 1e-7
TIE = 1e-9
REL_FIXED = 2.0 ** -9
TIE_FIXED = 2.0 ** -10


def parse(path):
    cases = []
    case = None
    vector = None
    with open(path) as handle:
        for lineno, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            key, values = fields[0], fields[1:]
            if key == "detect":
                case = {"id": int(values[0]), "ports": int(values[1]), "layers": int(values[2]),
                        "mode": int(values[3]), "list": int(values[4]), "sigma": float(values[5]),
                        "fixed": values[6] == "1", "vectors": []}
            elif key == "end":
                cases.append(case)
                case = None
            elif case is None:
                raise ValueError(f"{path}:{lineno}: line outside a case")
            elif key == "vec":
                vector = {"y": complex_list(values), "cand": []}
                case["vectors"].append(vector)
            elif key in ("z", "dec", "llr"):
                vector[key] = complex_list(values) if key != "llr" else [float(v) for v in values]
            elif key == "cand":
                vector["cand"].append((float(values[0]), complex_list(values[1:])))
            elif key in ("h", "filter"):
                case[key] = complex_list(values)
            elif key == "feedback":
                layers = case["layers"]
                case[key] = complex_list(values).reshape(layers, layers)
            elif key == "raw":
                layers = case["layers"]
                raw = [int(v) for v in values]
                case["sb"] = raw[0]
                case["wm"] = raw[1:1 + 4 * layers:4]
                case["ws"] = raw[2:2 + 4 * layers:4]
                case["vm"] = raw[3:3 + 4 * layers:4]
                case["vsh"] = raw[4:4 + 4 * layers:4]
                fb = raw[1 + 4 * layers:]
                case["fb"] = [[(fb[2 * (s * layers + t)], fb[2 * (s * layers + t) + 1]) for t in range(layers)]
                              for s in range(layers)]
            elif key in ("perm", "qr_perm", "codes"):
                case[key] = [int(v) for v in values]
            elif key == "list_layer":
                case[key] = int(values[0])
            else:
                case[key] = np.array([float(v) for v in values])
    if case is not None:
        raise ValueError(f"{path}: case {case['id']} has no end")
    return cases


def complex_list(values):
    data = np.array([float(v) for v in values])
    return data[0::2] + 1j * data[1::2]


def pam_levels(code):
    return np.arange(-(1 << code) + 1, 1 << code, 2)


def level_of(word, per_part):
    bits = [(word >> i) & 1 for i in range(per_part)]
    if per_part == 1:
        return 1 - 2 * bits[0]
    return (1 - 2 * bits[0]) * ((1 << (per_part - 1)) - level_of(word >> 1, per_part - 1))


@functools.lru_cache(maxsize=None)
def bits_of_level(level, per_part):
    for word in range(1 << per_part):
        if level_of(word, per_part) == level:
            return word
    raise ValueError(level)


def point_bits(code, point):
    return list(point_bits_cached(code, int(point.real), int(point.imag)))


@functools.lru_cache(maxsize=None)
def point_bits_cached(code, real, imag):
    point = complex(real, imag)
    re = bits_of_level(int(point.real), code)
    im = bits_of_level(int(point.imag), code)
    bits = []
    for i in range(code):
        bits += [(re >> i) & 1, (im >> i) & 1]
    return tuple(bits)


def slice_part(t, code):
    top = (1 << code) - 1
    return float(np.clip(2 * np.ceil(t / 2) - 1, -top, top))


def reversed_cholesky(gram):
    # gram = L^H L with L lower triangular and a real positive diagonal
    n = gram.shape[0]
    j = np.eye(n)[::-1]
    c = np.linalg.cholesky(j @ gram @ j)
    return j @ c.conj().T @ j


def blast_order(h, sigma, layers_left, tie):
    order = []
    left = list(layers_left)
    while left:
        sub = h[:, left]
        p = np.linalg.inv(sub.conj().T @ sub + sigma ** 2 * np.eye(len(left)))
        mse = np.real(np.diag(p))
        best = np.min(mse)
        ties = [left[i] for i in range(len(left)) if mse[i] <= best * (1 + tie)]
        order.append(ties)
        left.remove(ties[0])
    return order


def order_matches(model_perm, h, sigma, start, tie):
    # each stage may take any layer that ties with the least MSE of the layers left
    left = [n for n in range(h.shape[1]) if n not in model_perm[:start]]
    for s in range(start, len(model_perm)):
        ties = blast_order(h, sigma, left, tie)[0]
        if model_perm[s] not in ties:
            return False
        left.remove(model_perm[s])
    return True


def stage_diag2(h, sigma, order):
    hp = h[:, order]
    lower = reversed_cholesky(hp.conj().T @ hp + sigma ** 2 * np.eye(len(order)))
    return np.real(np.diag(lower)) ** 2, lower


def check_weights(case, problems):
    h = case["h"].reshape(case["layers"], case["ports"]).T
    sigma, layers, ports = case["sigma"], case["layers"], case["ports"]
    codes, perm = case["codes"], case["perm"]
    rel = REL_FIXED if case["fixed"] else REL
    tie = TIE_FIXED if case["fixed"] else TIE
    if not np.any(h):
        return
    q = min(case["list"], 8)
    selecting = case["mode"] == 2 and q >= 2

    # post-sort order against a direct V-BLAST ordering
    if not order_matches(perm, h, sigma, 1 if selecting else 0, tie):
        problems.append(f"order {perm} is not the V-BLAST order "
                        f"{[t[0] for t in blast_order(h, sigma, range(layers), 0)]}")
    if case["list_layer"] != perm[0]:
        problems.append(f"list layer {case['list_layer']} is not stage 0 ({perm[0]})")

    # selection rule against a brute-force evaluation of every layer
    if selecting:
        least = []
        for first in range(layers):
            rest = [n for n in range(layers) if n != first]
            order = [first] + [t[0] for t in blast_order(h, sigma, rest, 0)]
            d2, _ = stage_diag2(h, sigma, order)
            gain = LIST_GAIN[codes[first]][q - 1]
            least.append(min([gain * d2[0]] + list(d2[1:])))
        best = max(least)
        if least[perm[0]] < best * (1 - tie):
            problems.append(f"list layer {perm[0]} has least SNR {least[perm[0]]:.6g}, "
                            f"layer {int(np.argmax(least))} has {best:.6g}")

    # F, the feedback and the weights against a float solve in the model's order
    d2, lower = stage_diag2(h, sigma, perm)
    if not case["fixed"] and np.max(np.abs(d2 - case["d2"]) / d2) > REL:
        problems.append(f"post-sort diagonal {case['d2']} against {d2}")
    hp = h[:, perm]
    front = np.diag(1 / np.real(np.diag(lower))) @ np.linalg.inv(lower).conj().T @ hp.conj().T
    unit = lower / np.real(np.diag(lower))[:, None]
    filt = case["filter"].reshape(layers, ports)
    worst_f = 0.0
    worst_b = 0.0
    for s in range(layers):
        energy = MOD_ENERGY[codes[perm[s]]]
        keep = 1 - sigma ** 2 / d2[s]
        live = keep >= UNBIAS_FLOOR
        margin = abs(keep - UNBIAS_FLOOR) < 4 * rel
        if margin:
            continue
        gain = 1 / keep if live else 0.0
        row = np.sqrt(energy) * gain * front[s]
        if live:
            worst_f = max(worst_f, np.max(np.abs(filt[perm[s]] - row)) / np.max(np.abs(row)))
        elif np.any(filt[perm[s]] != 0):
            problems.append(f"dead stage {s} has a nonzero filter row")
        for t in range(s):
            value = gain * unit[s, t] * np.sqrt(energy / MOD_ENERGY[codes[perm[t]]])
            if 1 - sigma ** 2 / d2[t] < UNBIAS_FLOOR:
                value = 0
            worst_b = max(worst_b, abs(case["feedback"][s, t] - value) / max(1.0, abs(value)))
        if np.any(case["feedback"][s, s:] != 0):
            problems.append(f"feedback of stage {s} nonzero at or above the diagonal")
        if not case["fixed"]:
            expected_energy = keep / energy if live else 0.0
            if abs(case["energy"][s] - expected_energy) > REL * max(1e-3, expected_energy):
                problems.append(f"stage {s} energy weight {case['energy'][s]:.6g}, expected {expected_energy:.6g}")
        elif live:
            value = case["vm"][s] * 2.0 ** -case["vsh"][s]
            if abs(value - keep / energy) > 2.0 ** -15 * (keep / energy):
                problems.append(f"stage {s} energy weight {value:.6g}, expected {keep / energy:.6g}")
        sinr = (d2[s] - sigma ** 2) / sigma ** 2 if live else 0.0
        error = abs(case["weight"][perm[s]] - sinr / energy)
        if error > rel * max(1, sinr / energy) and not (case["fixed"] and sinr > 1e4):
            problems.append(f"stage {s} weight {case['weight'][perm[s]]:.6g}, expected {sinr / energy:.6g}")
    if worst_f > rel:
        problems.append(f"filter off a float solve by {worst_f:.3g} of the row")
    if worst_b > rel:
        problems.append(f"feedback off a float solve by {worst_b:.3g}")


def df_reference(case, vector):
    # ordered decision feedback on the model's filtered values, with the fallback LLRs
    layers, perm, codes = case["layers"], case["perm"], case["codes"]
    decisions = [0j] * layers
    llrs = {}
    points = []
    for s in range(layers):
        code = codes[perm[s]]
        u = vector["z"][perm[s]] - sum(case["feedback"][s, t] * points[t] for t in range(s))
        point = complex(slice_part(u.real, code), slice_part(u.imag, code))
        points.append(point)
        decisions[perm[s]] = point
        llrs[perm[s]] = fallback(code, point, (u.real, u.imag), case["weight"][perm[s]], 1.0)
    return decisions, [v for n in range(layers) for v in llrs[n]]


def fallback(code, point, parts, weight, unit):
    own = point_bits(code, point)
    values = []
    for i in range(2 * code):
        t = parts[i % 2]
        level = int(point.real if i % 2 == 0 else point.imag)
        counter = min((t - unit * int(lvl)) ** 2 for lvl in pam_levels(code)
                      if point_bits(code, complex(lvl, lvl))[2 * (i // 2)] != own[i])
        change = counter - (t - unit * level) ** 2
        values.append(weight(change if own[i] == 0 else -change) if callable(weight) else weight * (
            change if own[i] == 0 else -change))
    return values


def rnd(x, n):
    return (x + (1 << (n - 1))) >> n if n > 0 else x << -n


def pre_clip(x):
    return min(PRE_CLIP_HIGH, max(PRE_CLIP_LOW, x))


def fixed_fallback(code, point, u, wm, ws):
    return fallback(code, point, u, lambda d: pre_clip(rnd(d * wm * 256, 32 + ws)), GRID)


def df_fixed(case, vector):
    # the same on integers: cancellation, 19-bit saturation, slicing and the fallback LLR
    layers, perm, codes = case["layers"], case["perm"], case["codes"]
    z = [(int(round(v.real)), int(round(v.imag))) for v in vector["z"]]
    decisions = [0j] * layers
    llrs = {}
    points = []
    for s in range(layers):
        code = codes[perm[s]]
        zs = z[perm[s]]
        acc = [0, 0]
        for t in range(s):
            fr, fi = case["fb"][s][t]
            xr, xi = points[t]
            acc[0] += fr * xr - fi * xi
            acc[1] += fr * xi + fi * xr
        h = 4 - case["sb"]
        u = [min(Z_HIGH, max(Z_LOW, zs[i] - (rnd(acc[i], h) if h >= 0 else acc[i] << -h))) for i in range(2)]
        top = (1 << code) - 1
        point = tuple(min(top, max(-top, 2 * ((v + 2 * GRID - 1) >> 13) - 1)) for v in u)
        points.append(point)
        decisions[perm[s]] = complex(*point)
        llrs[perm[s]] = fixed_fallback(code, complex(*point), u, case["wm"][s], case["ws"][s])
    return decisions, [v for n in range(layers) for v in llrs[n]]


def list_reference(case, vector):
    # the whole list detector of the specification: listing, cancellation, slicing, costs and LLRs
    layers, perm, codes = case["layers"], case["perm"], case["codes"]
    fixed = case["fixed"]
    q = min(min(max(case["list"], 1), 8), 4 ** codes[perm[0]]) if case["mode"] == 2 else 1
    if fixed:
        z = [(int(round(v.real)), int(round(v.imag))) for v in vector["z"]]
        unit = GRID
    else:
        z = [(v.real, v.imag) for v in vector["z"]]
        unit = 1
    code0 = codes[perm[0]]
    top0 = (1 << code0) - 1
    near = []
    for re in range(-top0, top0 + 1, 2):
        for im in range(-top0, top0 + 1, 2):
            u = z[perm[0]]
            near.append(((u[0] - unit * re) ** 2 + (u[1] - unit * im) ** 2, re, im))
    near.sort()
    candidates = []
    for k in range(q):
        points, us, cost = [], [], 0
        for s in range(layers):
            code = codes[perm[s]]
            zs = z[perm[s]]
            if s == 0:
                point, u = (near[k][1], near[k][2]), zs
            else:
                if fixed:
                    acc = [0, 0]
                    for t in range(s):
                        fr, fi = case["fb"][s][t]
                        acc[0] += fr * points[t][0] - fi * points[t][1]
                        acc[1] += fr * points[t][1] + fi * points[t][0]
                    h = 4 - case["sb"]
                    u = tuple(min(Z_HIGH, max(Z_LOW, zs[i] - (rnd(acc[i], h) if h >= 0 else acc[i] << -h)))
                              for i in range(2))
                    point = tuple(min((1 << code) - 1, max(-(1 << code) + 1, 2 * ((v + 2 * GRID - 1) >> 13) - 1))
                                  for v in u)
                else:
                    value = complex(*zs) - sum(case["feedback"][s, t] * complex(*points[t]) for t in range(s))
                    u = (value.real, value.imag)
                    point = (slice_part(u[0], code), slice_part(u[1], code))
            distance = (u[0] - unit * point[0]) ** 2 + (u[1] - unit * point[1]) ** 2
            energy = u[0] ** 2 + u[1] ** 2
            if fixed:
                metric = rnd(case["wm"][s] * distance, case["ws"][s] + 14) - rnd(case["vm"][s] * energy,
                                                                                 case["vsh"][s] + 14)
                cost = max(-(1 << 26), min((1 << 26) - 1, cost + metric))
            else:
                cost += case["weight"][perm[s]] * distance - case["energy"][s] * energy
            points.append(point)
            us.append(u)
        candidates.append((cost, points, us))
    best = min(range(q), key=lambda k: (candidates[k][0], k))
    llrs = {}
    for s in range(layers):
        code = codes[perm[s]]
        values = []
        for i in range(2 * code):
            least = [None, None]
            for cost, points, _ in candidates:
                bit = point_bits(code, complex(*points[s]))[i]
                if least[bit] is None or cost < least[bit]:
                    least[bit] = cost
            if least[0] is not None and least[1] is not None:
                values.append(pre_clip(rnd((least[1] - least[0]) * 256, 18)) if fixed else least[1] - least[0])
            else:
                point = complex(*candidates[best][1][s])
                u = candidates[best][2][s]
                if fixed:
                    values.append(fixed_fallback(code, point, u, case["wm"][s], case["ws"][s])[i])
                else:
                    values.append(fallback(code, point, u, case["weight"][perm[s]], 1)[i])
        llrs[perm[s]] = values
    decisions = [0j] * layers
    for s in range(layers):
        decisions[perm[s]] = complex(*candidates[best][1][s])
    scale = 1024.0 if fixed else 1.0
    costs = [c[0] / scale for c in candidates]
    return decisions, costs, [v for n in range(layers) for v in llrs[n]]


def all_points(code):
    levels = pam_levels(code)
    return np.array([complex(a, b) for a in levels for b in levels])


@functools.lru_cache(maxsize=None)
def ml_grid(codes):
    sets = [all_points(c) / np.sqrt(MOD_ENERGY[c]) for c in codes]
    return np.array(list(itertools.product(*sets)))


def ml_search(case, y, codes):
    h = case["h"].reshape(case["layers"], case["ports"]).T
    grid = ml_grid(tuple(codes))
    residual = y[None, :] - grid @ h.T
    metric = np.sum(np.abs(residual) ** 2, axis=1)
    best = int(np.argmin(metric))
    return grid[best] * np.sqrt([MOD_ENERGY[c] for c in codes]), metric


def check_vectors(case, problems, totals):
    layers, perm, codes = case["layers"], case["perm"], case["codes"]
    h = case["h"].reshape(layers, case["ports"]).T
    sigma = case["sigma"]
    kind = "fixed" if case["fixed"] else "float"
    q = min(case["list"], 8) if case["mode"] == 2 else 1
    full = q >= 4 ** codes[perm[0]]
    exhaustive = layers == 2 and full
    ml_path = layers == 4 and all(c == 2 for c in codes) and case["mode"] == 2 and q == 8
    for v, vector in enumerate(case["vectors"]):
        y = vector["y"]
        if q == 1:
            totals[f"df_{kind}"] += 1
            decisions, llrs = df_fixed(case, vector) if case["fixed"] else df_reference(case, vector)
            tolerance = 0 if case["fixed"] else REL * max(1, np.max(np.abs(llrs)))
            if not np.array_equal(np.array(decisions), vector["dec"]):
                problems.append(f"vector {v}: DF decisions {vector['dec']}, NumPy DF {decisions}")
            elif np.max(np.abs(np.array(llrs) - vector["llr"])) > tolerance:
                problems.append(f"vector {v}: DF LLRs {vector['llr']} differ from NumPy DF {llrs}")
        totals[f"list_{kind}"] += 1
        decisions, costs, llrs = list_reference(case, vector)
        model_costs = [c for c, _ in vector["cand"]]
        tolerance = 0 if case["fixed"] else REL * max(1, np.max(np.abs(llrs)))
        if not np.array_equal(np.array(decisions), vector["dec"]):
            problems.append(f"vector {v}: list decisions {vector['dec']}, NumPy list detector {decisions}")
        elif not np.allclose(costs, model_costs, rtol=0 if case["fixed"] else REL, atol=0):
            problems.append(f"vector {v}: list costs {model_costs}, NumPy list detector {costs}")
        elif np.max(np.abs(np.array(llrs) - vector["llr"])) > tolerance:
            problems.append(f"vector {v}: list LLRs {vector['llr']} differ from NumPy list detector {llrs}")
        if exhaustive or ml_path:
            ml, _ = ml_search(case, y, codes)
            scale = np.sqrt([MOD_ENERGY[c] for c in codes])
            offsets = []
            for cost, stage_points in vector["cand"]:
                x = np.zeros(layers, dtype=complex)
                for s in range(layers):
                    x[perm[s]] = stage_points[s] / scale[perm[s]]
                offsets.append(cost - np.sum(np.abs(y - h @ x) ** 2) / sigma ** 2)
            spread = max(offsets) - min(offsets)
            in_list = any(np.allclose([p[perm.index(n)] for n in range(layers)], ml) for _, p in vector["cand"])
            name = f"ml{layers}_{kind}"
            totals[name] += 1
            totals[name + "_spread"] = max(totals[name + "_spread"], spread)
            if in_list and not np.allclose(ml, vector["dec"]):
                totals[name + "_miss"] += 1
                problems.append(f"vector {v}: exhaustive ML {ml} is in the list but {vector['dec']} is decided")
            limit = 1e-6 if not case["fixed"] else 0.05 * layers
            if spread > limit * (1 + max(abs(o) for o in offsets)):
                totals[name + "_cost"] += 1


def vector_iter(case):
    return case["vectors"]


def main():
    if len(sys.argv) != 2:
        print("usage: check_detect.py DUMP")
        return 2
    cases = parse(sys.argv[1])
    if not cases:
        print("no cases in the dump")
        return 1
    totals = {}
    for kind in ("float", "fixed"):
        totals[f"df_{kind}"] = 0
        totals[f"list_{kind}"] = 0
        for name in ("ml2", "ml4"):
            for suffix in ("", "_miss", "_spread", "_cost"):
                totals[f"{name}_{kind}{suffix}"] = 0
    failures = {"weights": 0, "df": 0, "list": 0, "ml2": 0, "ml4": 0}
    for case in cases:
        problems = []
        check_weights(case, problems)
        weight_problems = len(problems)
        check_vectors(case, problems, totals)
        kind = "bit-accurate" if case["fixed"] else "float64"
        for text in problems[:3]:
            print(f"case {case['id']} ({kind}, {case['layers']} layers, mode {case['mode']}, list {case['list']}): "
                  f"{text}")
        if len(problems) > 3:
            print(f"case {case['id']}: {len(problems) - 3} more problems")
        failures["weights"] += weight_problems > 0
        failures["df"] += any("DF" in text for text in problems)
        failures["list"] += any("list detector" in text for text in problems)
        failures["ml2"] += case["layers"] == 2 and len(problems) > weight_problems
        failures["ml4"] += case["layers"] == 4 and any("exhaustive" in text for text in problems)

    for kind, label in (("float", "float64"), ("fixed", "bit-accurate")):
        print(f"{label}: list size 1, {totals['df_' + kind]} vectors against NumPy decision feedback")
        print(f"{label}: {totals['list_' + kind]} vectors against a NumPy list detector")
        for name, text in (("ml2", "two layers, full list"), ("ml4", "four layers 16QAM, list of 8")):
            key = f"{name}_{kind}"
            print(f"{label}: {text}, {totals[key]} vectors, {totals[key + '_miss']} miss exhaustive ML with the ML "
                  f"point in the list, {totals[key + '_cost']} with candidate costs off the ML metric "
                  f"(worst spread {totals[key + '_spread']:.4g} in LLR units)")
    print(f"weights: {len(cases)} jobs against V-BLAST, the selection rule and a float solve")

    # the candidate costs are the ML metric up to a constant common to the list
    failures["ml_metric"] = totals["ml4_float_cost"] + totals["ml2_float_cost"]
    for key in ("df_float", "df_fixed", "list_float", "list_fixed", "ml2_float", "ml2_fixed", "ml4_float", "ml4_fixed"):
        if totals[key] == 0:
            print(f"no vectors for the {key} check")
            failures[key] = 1
    return report(failures)


def report(failures):
    known = known_issues()
    counted = 0
    for name, count in failures.items():
        if not count:
            continue
        if f"check_detect:{name}" in known:
            print(f"check {name}: {count} failures, known issue: {known[f'check_detect:{name}']}")
        else:
            print(f"check {name}: {count} failures")
            counted += 1
    print("check_detect: " + ("FAIL" if counted else "pass"))
    return 1 if counted else 0


def known_issues():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "known_issues.txt")
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split(None, 2)
                if len(fields) == 3 and fields[0] == "test-model":
                    known[fields[1]] = fields[2].strip()
    return known


if __name__ == "__main__":
    sys.exit(main())
