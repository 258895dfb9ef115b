#!/usr/bin/env python3
"""Cross-check of the C model's optimum weights and SINR bound with SciPy."""

import os
import subprocess
import sys

# one BLAS thread: the matrices are small, and threads on a busy machine cost far more than they save
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402
from scipy import integrate, linalg  # noqa: E402

CARRIER_HZ = 28.0e9
SAMPLE_RATE_HZ = 737.28e6
TAPS = 4
NUM_FREQ = 33
HALF_BAND_HZ = 300.0e6

# Tolerances
COVARIANCE_TOL = 1e-9  # relative Frobenius error of R
WEIGHT_TOL = 1e-6  # relative 2-norm error of w, wd, wa
BASIS_TOL = 1e-10  # projector onto the blocking subspace, C^H B, B^H B - I
SINR_TOL_DB = 0.01
NULL_TOL_DB = 0.01

CASES = [
    ("centre look", [
        "--source", "qam16,10,0", "--source", "noise,-30,10", "--source", "noise,45,10",
        "--snr", "20", "--constraint", "look,0"]),
    ("three looks, three interferers", [
        "--source", "qam16,-20,0", "--source", "qam16,5,20", "--source", "noise,50,10",
        "--source", "noise,-60,15", "--snr", "10",
        "--constraint", "look,-200e6", "--constraint", "look,0", "--constraint", "look,200e6"]),
    ("main-lobe interferer, derivative, lane mismatch", [
        "--source", "qam16,0,0", "--source", "noise,4,10", "--source", "noise,-40,10",
        "--snr", "15", "--constraint", "look,0", "--constraint", "derivative,0",
        "--lane", "3,0.5,2,1,0,0.02,0.01",
        "--lane", "7,-0.3,-3,1,0,0,0,-0.01,0.015",
        "--lane", "12,0.2,1.5,0.98,0.01,0.03,-0.02"]),
    ("eight elements, eight constraints", [
        "--elements", "8", "--source", "qam16,30,0,491.52e6,0.22",
        "--source", "noise,-10,10,600e6,0.1", "--snr", "5",
        "--constraint", "look,-250e6", "--constraint", "look,-100e6",
        "--constraint", "look,100e6", "--constraint", "look,250e6",
        "--constraint", "derivative,-250e6", "--constraint", "derivative,-100e6",
        "--constraint", "derivative,100e6", "--constraint", "derivative,250e6"]),
]


def parse(text):
    scene = {"sources": [], "lanes": {}, "constraints": [], "nulls": {}}
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        field = lines[i].split()
        i += 1
        key = field[0]
        if key in ("elements", "chips"):
            scene[key] = int(field[1])
        elif key in ("snr_db", "look_deg", "sinr_db", "sinr_bound_db", "sinr_block_db"):
            scene[key] = float(field[1])
        elif key == "source":
            scene["sources"].append((field[2], float(field[3]), float(field[4]),
                                     float(field[5]), float(field[6])))
        elif key == "lane":
            values = [float(v) for v in field[4:]]
            fir = np.array(values[0::2]) + 1j * np.array(values[1::2])
            scene["lanes"][int(field[1])] = (float(field[2]), float(field[3]), fir)
        elif key == "constraint":
            scene["constraints"].append((field[1], float(field[2])))
        elif key == "null_db":
            scene["nulls"][int(field[1])] = float(field[2])
        elif key == "matrix":
            rows, cols = int(field[2]), int(field[3])
            data = np.array([[float(v) for v in lines[i + r].split()] for r in range(rows)])
            scene[field[1]] = (data[:, 0::2] + 1j * data[:, 1::2]).reshape(rows, cols)
            i += rows
        else:
            raise ValueError(f"unparsed line: {lines[i - 1]}")
    return scene


# Independent model
def steering(elements, angle_deg, freq):
    e = np.repeat(np.arange(elements), TAPS)
    t = np.tile(np.arange(TAPS), elements)
    delay = e * np.sin(np.radians(angle_deg)) / (2.0 * CARRIER_HZ)
    return np.exp(-2j * np.pi * ((CARRIER_HZ + freq) * delay + freq * t / SAMPLE_RATE_HZ))


def steering_derivative(elements, angle_deg, freq, step=1e-4):
    # five-point difference in radians, error of order step^4
    def at(offset):
        return steering(elements, angle_deg + np.degrees(offset * step), freq)
    return (at(-2) - 8 * at(-1) + 8 * at(1) - at(2)) / (12 * step)


def lane_response(scene, freq):
    gain = np.ones(scene["elements"], dtype=complex)
    for elem, (gain_db, phase_deg, fir) in scene["lanes"].items():
        taps = np.exp(-2j * np.pi * freq * np.arange(len(fir)) / SAMPLE_RATE_HZ)
        gain[elem] = 10 ** (gain_db / 20) * np.exp(1j * np.radians(phase_deg)) * (fir @ taps)
    return np.repeat(gain, TAPS)


def raised_cosine_psd(freq, rate, rolloff):
    f = abs(freq)
    inner = (1 - rolloff) * rate / 2
    outer = (1 + rolloff) * rate / 2
    if f <= inner:
        return 1.0 / rate
    if f >= outer:
        return 0.0
    return 0.5 / rate * (1 + np.cos(np.pi / (rolloff * rate) * (f - inner)))


def source_covariance(scene, source):
    _, angle, power_db, rate, rolloff = source
    dim = TAPS * scene["elements"]

    def integrand(freq):
        a = lane_response(scene, freq) * steering(scene["elements"], angle, freq)
        r = raised_cosine_psd(freq, rate, rolloff) * np.outer(a, a.conj())
        return np.concatenate([r.real.ravel(), r.imag.ravel()])

    inner = (1 - rolloff) * rate / 2
    outer = (1 + rolloff) * rate / 2
    total = np.zeros(2 * dim * dim)
    for low, high in ((-outer, -inner), (-inner, 0.0), (0.0, inner), (inner, outer)):
        value, _ = integrate.quad_vec(integrand, low, high, epsabs=1e-15, epsrel=1e-13,
                                      norm="max")
        total += value
    r = total[:dim * dim].reshape(dim, dim) + 1j * total[dim * dim:].reshape(dim, dim)
    return 10 ** (power_db / 10) * r


def relative(a, b):
    return np.linalg.norm(a - b) / np.linalg.norm(b)


def sinr_db(w, rs, rin):
    return 10 * np.log10(np.real(w.conj() @ rs @ w) / np.real(w.conj() @ rin @ w))


def check_case(name, binary, args):
    run = subprocess.run([binary, "optimum"] + args, capture_output=True, text=True,
                         check=False, timeout=300)
    if run.returncode != 0:
        return False, f"CLI failed ({run.returncode}): {run.stderr.strip()}"
    scene = parse(run.stdout)
    elements = scene["elements"]
    dim = TAPS * elements

    # covariance from the source spectra by quadrature
    parts = [source_covariance(scene, s) for s in scene["sources"]]
    noise = 10 ** (-scene["snr_db"] / 10) * np.eye(dim)
    rs = parts[0]
    rin = sum(parts[1:], np.zeros((dim, dim), dtype=complex)) + noise
    r = rs + rin

    # constraints
    columns, response = [], []
    for kind, freq in scene["constraints"]:
        if kind == "look":
            columns.append(steering(elements, scene["look_deg"], freq))
            response.append(1.0)
        else:
            columns.append(steering_derivative(elements, scene["look_deg"], freq))
            response.append(0.0)
    c = np.array(columns).T
    f = np.array(response, dtype=complex)
    num = c.shape[1]

    # optimum, quiescent, blocking, GSC
    r_inv_c = linalg.solve(r, c, assume_a="pos")
    w = r_inv_c @ linalg.solve(c.conj().T @ r_inv_c, f)
    wd = c @ linalg.solve(c.conj().T @ c, f)
    null = linalg.null_space(c.conj().T)
    q, _ = linalg.qr(c, mode="full")
    b_model = scene["B"]
    projector = b_model @ b_model.conj().T
    wa = linalg.solve(b_model.conj().T @ r @ b_model, b_model.conj().T @ r @ wd,
                      assume_a="pos")
    wa_null = linalg.solve(null.conj().T @ r @ null, null.conj().T @ r @ wd, assume_a="pos")
    w_gsc = wd - null @ wa_null

    errors = {
        "R": relative(scene["R"], r),
        "Rs": relative(scene["Rs"], rs),
        "Rin": relative(scene["Rin"], rin),
    }
    basis = {
        "C": relative(scene["C"], c),
        "C^H B": np.abs(c.conj().T @ b_model).max() / np.abs(c).max(),
        "B^H B - I": np.abs(b_model.conj().T @ b_model - np.eye(dim - num)).max(),
        "P(null_space)": np.abs(projector - null @ null.conj().T).max(),
        "P(qr)": np.abs(projector - q[:, num:] @ q[:, num:].conj().T).max(),
    }
    weights = {
        "w": relative(scene["w"][:, 0], w),
        "wd": relative(scene["wd"][:, 0], wd),
        "wa": relative(scene["wa"][:, 0], wa),
        "w_gsc": relative(scene["w_gsc"][:, 0], w),
        "scipy gsc": relative(w_gsc, w),
    }
    bound_db = 10 * np.log10(linalg.eigh(rs, rin, eigvals_only=True)[-1])
    sinr = {
        "sinr": abs(scene["sinr_db"] - sinr_db(w, rs, rin)),
        "bound": abs(scene["sinr_bound_db"] - bound_db),
    }
    freqs = np.linspace(-HALF_BAND_HZ, HALF_BAND_HZ, NUM_FREQ)
    for index, source in scene["nulls"].items():
        angle = scene["sources"][index][1]
        levels = [20 * np.log10(abs(w.conj() @ steering(elements, angle, fr)) /
                                abs(w.conj() @ steering(elements, scene["look_deg"], fr)))
                  for fr in freqs]
        sinr[f"null {index}"] = abs(source - max(levels))

    failed = [k for k, v in errors.items() if not v <= COVARIANCE_TOL]
    failed += [k for k, v in basis.items() if not v <= BASIS_TOL]
    failed += [k for k, v in weights.items() if not v <= WEIGHT_TOL]
    failed += [k for k, v in sinr.items()
               if not v <= (NULL_TOL_DB if k.startswith("null") else SINR_TOL_DB)]
    detail = (f"dim {dim}, M {num}, R err {max(errors.values()):.1e}, "
              f"w err {weights['w']:.1e}, wa err {weights['wa']:.1e}, "
              f"basis err {max(basis.values()):.1e}, "
              f"SINR {scene['sinr_db']:.3f} dB (diff {sinr['sinr']:.1e}), "
              f"bound {bound_db:.3f} dB (diff {sinr['bound']:.1e})")
    if failed:
        detail += ", out of tolerance: " + ", ".join(failed)
    return not failed, detail


def source_covariance_gauss(scene, source, nodes=64):
    """The same spectral integral by Gauss-Legendre on each smooth piece of the spectrum."""
    _, angle, power_db, rate, rolloff = source
    inner = (1 - rolloff) * rate / 2
    outer = (1 + rolloff) * rate / 2
    x, weight = np.polynomial.legendre.leggauss(nodes)
    freqs, weights = [], []
    for low, high in ((-outer, -inner), (-inner, inner), (inner, outer)):
        freqs.append((high - low) / 2 * x + (high + low) / 2)
        weights.append((high - low) / 2 * weight)
    freqs = np.concatenate(freqs)
    scale = np.concatenate(weights) * np.array([raised_cosine_psd(fr, rate, rolloff)
                                                for fr in freqs])
    a = np.array([steering(scene["elements"], angle, fr) for fr in freqs]).T
    return 10 ** (power_db / 10) * (a * scale) @ a.conj().T


def steering_derivative_exact(elements, angle_deg, freq):
    e = np.repeat(np.arange(elements), TAPS)
    slope = -1j * np.pi * e * np.cos(np.radians(angle_deg)) * (1 + freq / CARRIER_HZ)
    return slope * steering(elements, angle_deg, freq)


def check_cascade(binary, chips):
    """Whole-array optimum of use case 1 on a cascade, with its block-diagonal GSC."""
    run = subprocess.run([binary, "optimum", str(chips)], capture_output=True, text=True,
                         check=False, timeout=300)
    if run.returncode != 0:
        return False, f"CLI failed ({run.returncode}): {run.stderr.strip()}"
    scene = parse(run.stdout)
    elements = scene["elements"]
    dim = TAPS * elements
    if scene["chips"] != chips or elements != 16 * chips:
        return False, f"dump is for {scene['chips']} chips and {elements} elements"

    parts = [source_covariance_gauss(scene, s) for s in scene["sources"]]
    rs = parts[0]
    rin = sum(parts[1:], np.zeros((dim, dim), dtype=complex)) + \
        10 ** (-scene["snr_db"] / 10) * np.eye(dim)
    r = rs + rin

    # derivative columns in closed form, checked against finite differences
    columns, response, difference = [], [], 0.0
    for kind, freq in scene["constraints"]:
        if kind == "look":
            columns.append(steering(elements, scene["look_deg"], freq))
            response.append(1.0)
        else:
            columns.append(steering_derivative_exact(elements, scene["look_deg"], freq))
            response.append(0.0)
            difference = max(difference, relative(steering_derivative(
                elements, scene["look_deg"], freq), columns[-1]))
    c = np.array(columns).T
    f = np.array(response, dtype=complex)
    num = c.shape[1]

    # whole-array LCMV, and the GSC whose blocking matrix is block-diagonal per chip
    r_inv_c = linalg.solve(r, c, assume_a="pos")
    w = r_inv_c @ linalg.solve(c.conj().T @ r_inv_c, f)
    wd = c @ linalg.solve(c.conj().T @ c, f)
    aux = 64 - num
    b_model = np.zeros((dim, aux * chips), dtype=complex)
    b_null = np.zeros((dim, aux * chips), dtype=complex)
    basis = {}
    for chip in range(chips):
        rows = slice(64 * chip, 64 * (chip + 1))
        cols = slice(aux * chip, aux * (chip + 1))
        block = scene["B"][:, cols]
        null = linalg.null_space(c[rows].conj().T)
        b_model[rows, cols] = block
        b_null[rows, cols] = null
        basis[f"C^H B chip {chip}"] = np.abs(c[rows].conj().T @ block).max() / np.abs(c).max()
        basis[f"B^H B - I chip {chip}"] = np.abs(block.conj().T @ block - np.eye(aux)).max()
        basis[f"P chip {chip}"] = np.abs(block @ block.conj().T - null @ null.conj().T).max()
    wa = linalg.solve(b_null.conj().T @ r @ b_null, b_null.conj().T @ r @ wd, assume_a="pos")
    w_block = wd - b_null @ wa

    errors = {"Rs": relative(scene["Rs"], rs), "Rin": relative(scene["Rin"], rin)}
    basis["C"] = relative(scene["C"], c)
    weights = {
        "finite differences": difference,
        "w": relative(scene["w"][:, 0], w),
        "wd": relative(scene["wd"][:, 0], wd),
        "w_block": relative(scene["w_block"][:, 0], w_block),
    }
    bound_db = 10 * np.log10(linalg.eigh(rs, rin, eigvals_only=True,
                                         subset_by_index=[dim - 1, dim - 1])[-1])
    sinr = {
        "sinr": abs(scene["sinr_db"] - sinr_db(w, rs, rin)),
        "block sinr": abs(scene["sinr_block_db"] - sinr_db(w_block, rs, rin)),
        "bound": abs(scene["sinr_bound_db"] - bound_db),
    }

    failed = [k for k, v in errors.items() if not v <= COVARIANCE_TOL]
    failed += [k for k, v in basis.items() if not v <= BASIS_TOL]
    failed += [k for k, v in weights.items() if not v <= WEIGHT_TOL]
    failed += [k for k, v in sinr.items() if not v <= SINR_TOL_DB]
    detail = (f"dim {dim}, M {num} per chip, R err {max(errors.values()):.1e}, "
              f"w err {weights['w']:.1e}, block w err {weights['w_block']:.1e}, "
              f"basis err {max(basis.values()):.1e}, "
              f"LCMV SINR {scene['sinr_db']:.3f} dB (diff {sinr['sinr']:.1e}), "
              f"block GSC SINR {scene['sinr_block_db']:.3f} dB (diff {sinr['block sinr']:.1e}), "
              f"bound {bound_db:.3f} dB (diff {sinr['bound']:.1e})")
    if failed:
        detail += ", out of tolerance: " + ", ".join(failed)
    return not failed, detail


def main():
    if len(sys.argv) not in (2, 3):
        print("usage: check_optimum.py path/to/ndb_scene [path/to/cascade_adapt_test]",
              file=sys.stderr)
        return 2
    runs = [(name, check_case, (sys.argv[1], args)) for name, args in CASES]
    if len(sys.argv) == 3:
        runs += [(f"whole array of {chips} chips", check_cascade, (sys.argv[2], chips))
                 for chips in (2, 4)]
    passed = failed = 0
    for name, check, args in runs:
        try:
            ok, detail = check(name, *args) if check is check_case else check(*args)
        except (OSError, ValueError, KeyError, IndexError, subprocess.TimeoutExpired,
                np.linalg.LinAlgError) as err:
            ok, detail = False, f"error: {err}"
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
