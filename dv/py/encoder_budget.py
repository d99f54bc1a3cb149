"""Splits the distance between the block's latent codes and the floating-point encoder into its quantization steps."""

import argparse
import pathlib
import sys

import numpy as np

import encoder as enc
import train
from check_encoder import load_network

WITHIN_LSB = 2
SWEEP_SCALES = (7, 8, 9, 10)


def load_crossings(case_dir):
    return [
        np.array([int(v, 16) for v in line.split()])
        for line in (case_dir / "crossings.txt").read_text().splitlines()
        if line.strip() and not line.startswith("#")
    ]


# STEPS
def dense_float(act, params):
    dense = params["dense_weight"].astype(np.float64) @ act.reshape(-1)
    return np.floor(enc.requant_float(dense, params["dense_bias"], params["dense_shift"], 511) + 0.5)


def half_lsb(values):
    return np.floor(np.asarray(values) * 2 + 0.5) / 2


def steps(codes, params):
    """Latent codes with the block's quantization applied one step at a time."""
    bias = params["conv_bias"][:, None]
    features = enc.features_int(codes, params["norm_scale"])
    conv = enc.conv_sums(features, params["conv_weight"])
    act = enc.requant_int(conv, bias, params["conv_shift"], 255)
    dense = params["dense_weight"].astype(np.int64) @ act.reshape(-1)

    # One more fraction bit at the same scale and clamp, first on the activations, then on both
    fine_features = half_lsb(enc.features_float(codes, params["norm_scale"]))
    fine_conv = enc.conv_sums(fine_features, params["conv_weight"].astype(np.float64))
    return {
        "features": enc.network_float(features.astype(np.float64), params),
        "activations": dense_float(act.astype(np.float64), params),
        "latents": enc.requant_int(dense, params["dense_bias"], params["dense_shift"], 511),
        "activations, 9 bits": dense_float(half_lsb(enc.requant_float(conv, bias, params["conv_shift"], 255)), params),
        "both, 9 bits": dense_float(half_lsb(enc.requant_float(fine_conv, bias, params["conv_shift"], 255)), params),
    }


def clamps(codes, params):
    """Nonzero and clamped counts of the reference's features, activations and latents, and its latents."""
    values = enc.decode_code(codes).astype(np.float64)
    total = values.sum()
    features = values * 2.0 ** params["norm_scale"] / total if total else np.zeros_like(values)
    conv = enc.conv_sums(np.minimum(features, 255.0), params["conv_weight"].astype(np.float64))
    act = np.maximum(conv + params["conv_bias"][:, None], 0.0) / 2.0 ** params["conv_shift"]
    dense = params["dense_weight"].astype(np.float64) @ np.minimum(act, 255.0).reshape(-1)
    latent = np.maximum(dense + params["dense_bias"], 0.0) / 2.0 ** params["dense_shift"]
    counts = np.array([[(v > 0).sum(), (v > top).sum()] for v, top in ((features, 255), (act, 255), (latent, 511))])
    return counts, np.minimum(latent, 511.0)


def budget(name, params, crossings):
    within = {}
    within_nonzero = nonzero = 0
    clamp_counts = np.zeros((3, 2), dtype=np.int64)
    squared_error = 0.0
    for codes in crossings:
        reference = enc.encode_float(codes, params)
        latents = steps(codes, params)
        _, _, _, dense, block = enc.encode_int(codes, params)
        if not np.array_equal(latents["latents"], block):
            raise RuntimeError(f"{name}: the last step differs from the integer encoder")
        for step, codes_out in latents.items():
            within[step] = within.get(step, 0) + int((np.abs(codes_out - reference) <= WITHIN_LSB).sum())
        live = reference > 0
        within_nonzero += int(((np.abs(block - reference) <= WITHIN_LSB) & live).sum())
        nonzero += int(live.sum())
        counts, unrounded = clamps(codes, params)
        clamp_counts += counts

        # Latent error before its rounding, where the reference is above zero
        block_unrounded = np.minimum(np.maximum(dense + params["dense_bias"], 0) / 2.0 ** params["dense_shift"], 511.0)
        squared_error += float(((block_unrounded - unrounded)[live] ** 2).sum())
    total = enc.NUM_LATENT * len(crossings)
    shares = {step: 100 * count / total for step, count in within.items()}
    shares["latents, nonzero reference"] = 100 * within_nonzero / max(nonzero, 1)
    spread = list(100 * clamp_counts[:, 1] / np.maximum(clamp_counts[:, 0], 1))
    spread.append(clamp_counts[1, 0] / len(crossings))
    spread.append(100 * (total - nonzero) / total)
    spread.append(np.sqrt(squared_error / max(nonzero, 1)))
    return shares, spread


def sweep_row(params, crossings):
    """Shares within reach after the feature step and for the block, and crossings with a clamped feature."""
    within_features = within = clamped = 0
    for codes in crossings:
        reference = enc.encode_float(codes, params)
        latents = steps(codes, params)
        within_features += int((np.abs(latents["features"] - reference) <= WITHIN_LSB).sum())
        within += int((np.abs(latents["latents"] - reference) <= WITHIN_LSB).sum())
        clamped += int(clamps(codes, params)[0][0, 1] > 0)
    total = enc.NUM_LATENT * len(crossings)
    return 100 * within / total, 100 * within_features / total, 100 * clamped / len(crossings)


# REPORT
def print_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) if i else str(cell).ljust(width)
                        for i, (cell, width) in enumerate(zip(row, widths))))
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=pathlib.Path, default=pathlib.Path("dv/tests/cases"))
    parser.add_argument("--no-sweep", action="store_true", help="skip the NORM_SCALE sweep")
    args = parser.parse_args()

    names = sorted(p.name for p in args.cases.iterdir() if (p / "network.txt").exists())
    if not names:
        print(f"FAIL no case in {args.cases}")
        return 1

    print(f"Latent codes within {WITHIN_LSB} LSB of the floating-point encoder fed with channel values, "
          "the block's steps applied in order (%)")
    rows, clamp_rows = [], []
    for name in names:
        params = load_network(args.cases / name / "network.txt")
        crossings = load_crossings(args.cases / name)
        shares, spread = budget(name, params, crossings)
        setting = f"{params['norm_scale']}/{params['conv_shift']}/{params['dense_shift']}"
        rows.append([name, setting] + [f"{share:.2f}" for share in shares.values()])
        clamp_rows.append([name] + [f"{value:.2f}" for value in spread])
    print_table(["case", "k/conv/dense", "features", "activations", "latents", "act. 9 bits", "both 9 bits",
                 "nonzero ref."], rows)

    print("Reference values above their clamp (% of the nonzero ones), nonzero activations per crossing, "
          "reference codes at zero (%), and latent error before rounding where the reference is above zero (LSB rms)")
    print_table(["case", "features", "activations", "latents", "nonzero act.", "zero codes", "error rms"],
                clamp_rows)

    if args.no_sweep:
        return 0
    print(f"NORM_SCALE sweep from {pathlib.Path(train.__file__).name}, shifts calibrated again for each scale: "
          f"latent codes within {WITHIN_LSB} LSB for the block and after the feature step alone (%), "
          "and crossings with a clamped feature (%)")
    sweep = {name: [name] for name in names}
    for scale in SWEEP_SCALES:
        _, cases = train.make_cases(norm_scale=scale)
        for name, params, crossings, _, _ in cases:
            if name in sweep:
                share, share_features, clamped = sweep_row(params, crossings)
                sweep[name].append(f"{share:.2f} / {share_features:.2f} / {clamped:.1f}")
    print_table(["case"] + [f"k = {scale}" for scale in SWEEP_SCALES], list(sweep.values()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
