"""Compares the accumulators and latent codes seen in the RTL with onnxruntime and a floating-point encoder."""

import argparse
import pathlib
import sys

import numpy as np

import encoder as enc

EMPTY = 1 << 0
UNUSABLE = (1 << 5) | (1 << 6) | (1 << 9)   # LANE_DOWN, LANE_ERR, WEIGHT_ERR
WITHIN_LSB = 2
WITHIN_SHARE = 0.99


def load_network(path):
    fields = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        key, *values = line.split()
        fields[key] = np.array([int(v) for v in values], dtype=np.int64)
    return {
        "norm_scale": int(fields["norm_scale"][0]),
        "conv_shift": int(fields["conv_shift"][0]),
        "dense_shift": int(fields["dense_shift"][0]),
        "conv_weight": fields["conv_weight"].reshape(enc.NUM_TILES, enc.NUM_FILTERS, 3, 3),
        "conv_bias": fields["conv_bias"],
        "dense_weight": fields["dense_weight"].reshape(enc.NUM_LATENT, enc.NUM_ACT),
        "dense_bias": fields["dense_bias"],
    }


def load_rows(dump, mapping, crossings):
    """Data frames of the dump whose sender carried a case crossing."""
    placed = {}
    for line in mapping.read_text().splitlines():
        sender, index = line.split()
        placed[int(sender)] = int(index)
    rows = []
    skipped = 0
    for line in dump.read_text().splitlines():
        parts = line.split()
        sender = int(parts[1])
        status = int(parts[3], 16)
        if sender not in placed or status & EMPTY:
            continue
        if status & UNUSABLE or "NA" in parts[20:36]:
            skipped += 1
            continue
        latent = np.array([int(v) for v in parts[4:20]])
        dense = np.array([int(v) for v in parts[20:36]])
        conv = np.array([int(v) for v in parts[36:132]]).reshape(enc.NUM_CONV, 4)
        rows.append((crossings[placed[sender]], latent, dense, conv))
    return rows, skipped, len(placed)


def check_case(name, case_dir, out_dir, sessions):
    params = load_network(case_dir / "network.txt")
    crossings = [
        np.array([int(v, 16) for v in line.split()])
        for line in (case_dir / "crossings.txt").read_text().splitlines()
        if line.strip() and not line.startswith("#")
    ]
    dump = out_dir / f"{name}.txt"
    mapping = out_dir / f"{name}.txt.map"
    if not dump.exists() or not mapping.exists():
        print(f"FAIL {name}: no RTL dump in {out_dir}")
        return False
    rows, skipped, placed = load_rows(dump, mapping, crossings)
    if len(rows) < 0.9 * placed:
        print(f"FAIL {name}: only {len(rows)} of {placed} crossings compared ({skipped} unusable)")
        return False

    conv_model, dense_model = sessions(params)
    conv_errors = dense_errors = 0
    within = within_e2e = total = 0
    for codes, latent, dense, conv in rows:
        features = enc.features_int(codes, params["norm_scale"])
        images = features.reshape(1, enc.NUM_TILES, 4, 4).astype(np.uint8)
        onnx_conv = conv_model.run(None, {"x": images})[0].reshape(enc.NUM_CONV, 4)
        conv_errors += int((onnx_conv != conv).any())
        act = enc.requant_int(onnx_conv, params["conv_bias"][:, None], params["conv_shift"], 255)
        onnx_dense = dense_model.run(None, {"a": act.reshape(1, -1).astype(np.uint8)})[0][0]
        dense_errors += int((onnx_dense != dense).any())

        float_conv = enc.conv_sums(features.astype(np.float64), params["conv_weight"].astype(np.float64))
        float_act = enc.requant_float(float_conv, params["conv_bias"][:, None], params["conv_shift"], 255)
        float_latent = enc.requant_float(
            params["dense_weight"] @ float_act.reshape(-1), params["dense_bias"], params["dense_shift"], 511
        )
        within += int((np.abs(latent - float_latent) <= WITHIN_LSB).sum())
        within_e2e += int((np.abs(latent - enc.encode_float(codes, params)) <= WITHIN_LSB).sum())
        total += enc.NUM_LATENT

    share = within / total
    share_e2e = within_e2e / total
    ok = conv_errors == 0 and dense_errors == 0 and share >= WITHIN_SHARE
    print(
        f"{'PASS' if ok else 'FAIL'} {name}: {len(rows)} frames, convolution mismatches {conv_errors}, "
        f"dense mismatches {dense_errors}, latent codes within {WITHIN_LSB} LSB of the float network "
        f"on the 8-bit features {100 * share:.2f}%, of the float encoder from channel values "
        f"{100 * share_e2e:.2f}%"
    )
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=pathlib.Path, default=pathlib.Path("dv/tests/cases"))
    parser.add_argument("--out", type=pathlib.Path, required=True, help="folder of the RTL dumps")
    args = parser.parse_args()

    import onnxruntime as ort

    def sessions(params):
        options = ort.SessionOptions()
        options.log_severity_level = 3
        return [ort.InferenceSession(m, options, providers=["CPUExecutionProvider"])
                for m in enc.onnx_models(params)]

    names = sorted(p.name for p in args.cases.iterdir() if (p / "network.txt").exists())
    results = [check_case(name, args.cases / name, args.out, sessions) for name in names]
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if results and all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
