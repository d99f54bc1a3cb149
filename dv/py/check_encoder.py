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


def check_case(name, case_dir, out_dir, sessions, known):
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
        return "FAIL"
    rows, skipped, placed = load_rows(dump, mapping, crossings)
    if len(rows) < 0.9 * placed:
        print(f"FAIL {name}: only {len(rows)} of {placed} crossings compared ({skipped} unusable)")
        return "FAIL"

    conv_model, dense_model = sessions(params)
    conv_errors = dense_errors = latent_errors = 0
    within = within_features = total = 0
    for codes, latent, dense, conv in rows:
        features = enc.features_int(codes, params["norm_scale"])
        images = features.reshape(1, enc.NUM_TILES, 4, 4).astype(np.uint8)
        onnx_conv = conv_model.run(None, {"x": images})[0].reshape(enc.NUM_CONV, 4)
        conv_errors += int((onnx_conv != conv).any())
        act = enc.requant_int(onnx_conv, params["conv_bias"][:, None], params["conv_shift"], 255)
        onnx_dense = dense_model.run(None, {"a": act.reshape(1, -1).astype(np.uint8)})[0][0]
        dense_errors += int((onnx_dense != dense).any())
        onnx_latent = enc.requant_int(onnx_dense, params["dense_bias"], params["dense_shift"], 511)
        latent_errors += int((onnx_latent != latent).any())

        within += int((np.abs(latent - enc.encode_float(codes, params)) <= WITHIN_LSB).sum())
        float_network = enc.network_float(features.astype(np.float64), params)
        within_features += int((np.abs(latent - float_network) <= WITHIN_LSB).sum())
        total += enc.NUM_LATENT

    share = within / total
    share_features = within_features / total
    exact = conv_errors == 0 and dense_errors == 0 and latent_errors == 0
    ok = exact and share >= WITHIN_SHARE and share_features >= WITHIN_SHARE
    # A listed accuracy miss is reported but does not fail the run; a mismatch always does.
    verdict = "PASS" if ok else "KNOWN FAIL" if exact and name in known else "FAIL"
    print(
        f"{verdict} {name}: {len(rows)} frames, mismatching frames: convolution "
        f"{conv_errors}, dense {dense_errors}, latent {latent_errors}; latent codes within {WITHIN_LSB} LSB "
        f"of the float encoder from channel values {100 * share:.2f}%, of the float network on the "
        f"block's features {100 * share_features:.2f}% (limit {100 * WITHIN_SHARE:.0f}%)"
    )
    if verdict == "KNOWN FAIL":
        print(f"  listed known issue: {known[name]}")
    return verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=pathlib.Path, default=pathlib.Path("dv/tests/cases"))
    parser.add_argument("--out", type=pathlib.Path, required=True, help="folder of the RTL dumps")
    parser.add_argument("--known", type=pathlib.Path, default=pathlib.Path("dv/known_failures.tsv"),
                        help="accuracy misses listed as known issues")
    args = parser.parse_args()

    import onnxruntime as ort

    def sessions(params):
        options = ort.SessionOptions()
        options.log_severity_level = 3
        return [ort.InferenceSession(m, options, providers=["CPUExecutionProvider"])
                for m in enc.onnx_models(params)]

    known = {}
    for line in args.known.read_text().splitlines()[1:]:
        target, case, reason = line.split("\t")
        if target == "encoder-check":
            known[case] = reason
    names = sorted(p.name for p in args.cases.iterdir() if (p / "network.txt").exists())
    results = [check_case(name, args.cases / name, args.out, sessions, known) for name in names]
    counts = {verdict: results.count(verdict) for verdict in ("PASS", "KNOWN FAIL", "FAIL")}
    print(f"{counts['PASS']} passed, {counts['KNOWN FAIL']} failed as listed known issues, {counts['FAIL']} failed")
    return 0 if results and counts["FAIL"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
