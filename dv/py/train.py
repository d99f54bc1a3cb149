"""Trains the small autoencoder in NumPy and writes every encoder test case."""

import argparse
import pathlib

import numpy as np

import encoder as enc

RNG_SEED = 20261220
CALIBRATION_CROSSINGS = 512
NORM_SCALE = 8   # a channel that carries the whole sum reaches full scale


# SYNTHETIC INPUTS
def shower_values(rng, count):
    """Electromagnetic-like showers on the 4 x 12 strip of three tiles, plus noise."""
    rows, cols = np.mgrid[0:4, 0:12]
    values = np.zeros((count, 4, 12))
    kind = rng.random(count)
    for n in range(count):
        noise = rng.exponential(40.0, size=(4, 12)) * (rng.random((4, 12)) < 0.3)
        if kind[n] < 0.1:
            values[n] = 0.0
            continue
        if kind[n] < 0.25:
            values[n] = noise
            continue
        centre_y = rng.uniform(-0.5, 3.5)
        centre_x = rng.uniform(-0.5, 11.5)
        width = rng.uniform(0.4, 1.6)
        energy = 10.0 ** rng.uniform(2.5, 7.3)
        profile = np.exp(-((rows - centre_y) ** 2 + (cols - centre_x) ** 2) / (2 * width**2))
        values[n] = energy * profile / profile.sum() + noise
    # strip column c of row y is tile c // 4, column c % 4
    tiles = values.reshape(count, 4, 3, 4).transpose(0, 2, 1, 3)
    return np.minimum(tiles.reshape(count, 48), 4_063_232)


def saturate_some(rng, codes, share):
    saturated = rng.random(len(codes)) < share
    codes[saturated, rng.integers(0, 48, saturated.sum())] = 0xFF
    return codes


def codes_for(rng, count):
    return saturate_some(rng, enc.encode_value(shower_values(rng, count)), 0.02)


def tile_shower_codes(rng, count):
    """At most one shower inside each tile, a few empty crossings and a few saturated channels."""
    rows, cols = np.mgrid[0:4, 0:4]
    values = np.zeros((count, enc.NUM_TILES, 4, 4))
    for n in range(count):
        if rng.random() < 0.07:
            continue
        for tile in range(enc.NUM_TILES):
            values[n, tile] = rng.exponential(30.0, size=(4, 4)) * (rng.random((4, 4)) < 0.2)
            if rng.random() < 0.6:
                centre_y, centre_x = rng.uniform(-0.5, 3.5, 2)
                width = rng.uniform(0.4, 1.6)
                energy = 10.0 ** rng.uniform(2.5, 7.0)
                profile = np.exp(-((rows - centre_y) ** 2 + (cols - centre_x) ** 2) / (2 * width**2))
                values[n, tile] += energy * profile / profile.sum()
    values = np.minimum(values.reshape(count, enc.NUM_CHANNELS), 4_063_232)
    return saturate_some(rng, enc.encode_value(values), 0.03)


def narrow_core_codes(rng, count):
    """One core per tile whose exponent drops by four for every cell of distance."""
    codes = np.zeros((count, enc.NUM_TILES, 4, 4), dtype=np.int64)
    rows, cols = np.mgrid[0:4, 0:4]
    for n in range(count):
        if rng.random() < 0.08:
            continue
        for tile in range(enc.NUM_TILES):
            if rng.random() < 0.3:
                continue
            centre_y, centre_x = rng.integers(0, 4, 2)
            distance = np.abs(rows - centre_y) + np.abs(cols - centre_x)
            exponent = int(rng.integers(6, 16)) - 4 * distance
            mantissa = rng.integers(0, 16, (4, 4))
            codes[n, tile] = np.where(exponent > 0, (np.maximum(exponent, 0) << 4) | mantissa, 0)
    return saturate_some(rng, codes.reshape(count, enc.NUM_CHANNELS), 0.02)


# FLOAT MODEL
def dot(a, b):
    """Matrix product over the last axis of a and the second last of b.

    NumPy sums the products in a fixed order. BLAS sums in the order of the kernel it picks for the
    processor, which changed the trained weights in their last bits.
    """
    rows = np.ascontiguousarray(a)[..., :, None, :]
    columns = np.ascontiguousarray(np.swapaxes(b, -1, -2))[..., None, :, :]
    return np.multiply(rows, columns, order="C").sum(axis=-1)


def im2col():
    """Index of the padded 3 x 5 x 5 input that feeds each convolution tap."""
    index = np.zeros((enc.NUM_TILES, 4, 9), dtype=np.int64)
    for tile in range(enc.NUM_TILES):
        for position in range(4):
            oy, ox = divmod(position, 2)
            for tap in range(9):
                dy, dx = divmod(tap, 3)
                index[tile, position, tap] = tile * 25 + (2 * oy + dy) * 5 + (2 * ox + dx)
    return index


def pad_inputs(x):
    images = x.reshape(-1, enc.NUM_TILES, 4, 4)
    padded = np.zeros((x.shape[0], enc.NUM_TILES, 5, 5))
    padded[:, :, :4, :4] = images
    return padded.reshape(x.shape[0], -1)


class Autoencoder:
    def __init__(self, rng):
        self.params = {
            "w1": rng.normal(0, 0.3, (enc.NUM_TILES, enc.NUM_FILTERS, 9)),
            "b1": np.zeros((enc.NUM_TILES, enc.NUM_FILTERS)),
            "w2": rng.normal(0, 0.1, (enc.NUM_LATENT, enc.NUM_ACT)),
            "b2": np.zeros(enc.NUM_LATENT),
            "w3": rng.normal(0, 0.1, (enc.NUM_CHANNELS, enc.NUM_LATENT)),
            "b3": np.zeros(enc.NUM_CHANNELS),
        }
        self.index = im2col()

    def forward(self, x):
        p = self.params
        cols = pad_inputs(x)[:, self.index]                      # (N, 3, 4, 9)
        pre1 = dot(cols, np.swapaxes(p["w1"], 1, 2)).transpose(0, 1, 3, 2) + p["b1"][None, :, :, None]
        act1 = np.maximum(pre1, 0).reshape(x.shape[0], -1)      # (N, 96), i = 32t + 4f + j
        pre2 = dot(act1, p["w2"].T) + p["b2"]
        latent = np.maximum(pre2, 0)
        recon = dot(latent, p["w3"].T) + p["b3"]
        return cols, pre1, act1, pre2, latent, recon

    def step(self, x, state, rate):
        p = self.params
        cols, pre1, act1, pre2, latent, recon = self.forward(x)
        count = x.shape[0]
        grad_recon = 2 * (recon - x) / count
        grads = {"w3": dot(grad_recon.T, latent), "b3": grad_recon.sum(0)}
        grad_pre2 = dot(grad_recon, p["w3"]) * (pre2 > 0)
        grads["w2"] = dot(grad_pre2.T, act1)
        grads["b2"] = grad_pre2.sum(0)
        grad_pre1 = dot(grad_pre2, p["w2"]).reshape(pre1.shape) * (pre1 > 0)
        # sum over crossings and positions
        grads["w1"] = dot(grad_pre1.transpose(1, 2, 0, 3).reshape(enc.NUM_TILES, enc.NUM_FILTERS, -1),
                          cols.transpose(1, 0, 2, 3).reshape(enc.NUM_TILES, -1, 9))
        grads["b1"] = grad_pre1.sum(axis=(0, 3))

        # Adam. The decay powers are running products, so no pow of the maths library enters.
        state["decay_m"] *= 0.9
        state["decay_v"] *= 0.999
        for key, grad in grads.items():
            state["m"][key] = 0.9 * state["m"][key] + 0.1 * grad
            state["v"][key] = 0.999 * state["v"][key] + 0.001 * grad**2
            m_hat = state["m"][key] / (1 - state["decay_m"])
            v_hat = state["v"][key] / (1 - state["decay_v"])
            p[key] -= rate * m_hat / (np.sqrt(v_hat) + 1e-8)
        return float(((recon - x) ** 2).mean())

    def train(self, x, rng, epochs=60, batch=128, rate=3e-3):
        state = {"decay_m": 1.0, "decay_v": 1.0, "m": {}, "v": {}}
        for key, value in self.params.items():
            state["m"][key] = np.zeros_like(value)
            state["v"][key] = np.zeros_like(value)
        loss = 0.0
        for _ in range(epochs):
            order = rng.permutation(x.shape[0])
            for start in range(0, x.shape[0], batch):
                loss = self.step(x[order[start:start + batch]], state, rate)
        return loss


# QUANTIZATION
def shift_for(values, top):
    """Smallest shift that brings the largest value within top, at most 15."""
    peak = float(np.max(values))
    return next((shift for shift in range(15) if peak <= top * 2.0**shift), 15)


def calibrate_conv(params, calibration_codes):
    features = np.stack([enc.features_int(c, params["norm_scale"]) for c in calibration_codes])
    conv = enc.conv_sums(features, params["conv_weight"])
    params["conv_shift"] = shift_for(np.maximum(conv + params["conv_bias"][:, None], 0), 255)
    act = enc.requant_int(conv, params["conv_bias"][:, None], params["conv_shift"], 255)
    return act.reshape(len(calibration_codes), -1)


def calibrate_dense(params, act):
    dense = act @ params["dense_weight"].T
    params["dense_shift"] = shift_for(np.maximum(dense + params["dense_bias"], 0), 511)
    return params


def calibrate(params, calibration_codes):
    """Shifts from the largest activation and latent over the calibration crossings.

    No calibration crossing clamps an activation or a latent, which leaves up to one bit of
    headroom in the latent codes.
    """
    return calibrate_dense(params, calibrate_conv(params, calibration_codes))


def quantize(model, norm_scale, calibration_codes):
    """Integer weights and biases for features scaled by 2^norm_scale, shifts calibrated."""
    p = model.params
    feature_scale = 2.0**norm_scale
    w1_scale = np.abs(p["w1"]).max() / 31.0
    conv_weight = np.clip(np.round(p["w1"] / w1_scale), -32, 31).astype(np.int64)
    params = {
        "norm_scale": norm_scale,
        "conv_weight": conv_weight.reshape(enc.NUM_TILES, enc.NUM_FILTERS, 3, 3),
        "conv_bias": np.clip(np.round(p["b1"].reshape(-1) * feature_scale / w1_scale), -32768, 32767).astype(np.int64),
    }
    act = calibrate_conv(params, calibration_codes)

    w2_scale = np.abs(p["w2"]).max() / 31.0
    act_scale = feature_scale / w1_scale / 2.0 ** params["conv_shift"]
    params["dense_weight"] = np.clip(np.round(p["w2"] / w2_scale), -32, 31).astype(np.int64)
    params["dense_bias"] = np.clip(np.round(p["b2"] * act_scale / w2_scale), -32768, 32767).astype(np.int64)
    return calibrate_dense(params, act)


def random_params(rng, norm_scale, weight_limits, conv_bias_limit, dense_bias_limit, calibration_codes):
    """Uniform weights and biases, with 32 standing for the full signed 6-bit range."""
    conv_limit, dense_limit = weight_limits
    params = {
        "norm_scale": norm_scale,
        "conv_weight": rng.integers(-conv_limit, min(conv_limit, 31) + 1, (enc.NUM_TILES, enc.NUM_FILTERS, 3, 3)),
        "conv_bias": rng.integers(-conv_bias_limit, conv_bias_limit + 1, enc.NUM_CONV),
        "dense_weight": rng.integers(-dense_limit, min(dense_limit, 31) + 1, (enc.NUM_LATENT, enc.NUM_ACT)),
        "dense_bias": rng.integers(-dense_bias_limit, dense_bias_limit + 1, enc.NUM_LATENT),
    }
    return calibrate(params, calibration_codes)


def add_anomaly_settings(params, codes):
    latents = np.stack([enc.encode_int(c, params)[4] for c in codes[:64]])
    params["latent_ref"] = np.clip(np.round(latents.mean(0)), 0, 511).astype(np.int64)
    distances = np.abs(latents - params["latent_ref"]).sum(1)
    params["threshold"] = int(np.clip(np.percentile(distances, 80), 0, 65535))
    return params


# CASE FILES
def write_case(directory, params, codes, latency=12, align=4, orbit_len=64):
    directory.mkdir(parents=True, exist_ok=True)
    lines = [
        f"latency {latency}",
        f"align {align}",
        f"orbit_len {orbit_len}",
        f"norm_scale {params['norm_scale']}",
        f"conv_shift {params['conv_shift']}",
        f"dense_shift {params['dense_shift']}",
        f"threshold {params['threshold']}",
        "conv_bias " + " ".join(str(v) for v in params["conv_bias"]),
        "dense_bias " + " ".join(str(v) for v in params["dense_bias"]),
        "latent_ref " + " ".join(str(v) for v in params["latent_ref"]),
        "# t k dy dx order",
        "conv_weight " + " ".join(str(v) for v in params["conv_weight"].reshape(-1)),
        "# g i order",
        "dense_weight " + " ".join(str(v) for v in params["dense_weight"].reshape(-1)),
    ]
    (directory / "network.txt").write_text("\n".join(lines) + "\n")
    (directory / "crossings.txt").write_text(
        "\n".join(" ".join(f"{c:02x}" for c in row) for row in codes) + "\n"
    )


def make_cases(norm_scale=NORM_SCALE, crossings=300):
    """Every case from the fixed seed, as name, network, crossings, calibration crossings and placement.

    All sets share norm_scale. The inputs and weights do not depend on it, only the biases of the
    trained set, the shifts and the anomaly settings.
    """
    rng = np.random.default_rng(RNG_SEED)
    train_codes = codes_for(rng, 4000)
    calibration = train_codes[:CALIBRATION_CROSSINGS]
    cases = []

    # Trained set
    train_features = np.stack([enc.features_float(c, 8) for c in train_codes]) / 256.0
    model = Autoencoder(rng)
    loss = model.train(train_features, rng)
    trained = add_anomaly_settings(quantize(model, norm_scale, calibration), train_codes)
    cases.append(("ae_trained", trained, codes_for(rng, crossings), calibration, {}))

    # Random sets on the training showers
    for index in range(2):
        params = random_params(rng, norm_scale, (32, 32), 2000, 20000, calibration)
        params = add_anomaly_settings(params, train_codes)
        cases.append((f"ae_random{index}", params, codes_for(rng, crossings), calibration, {}))

    # Random set on showers kept inside their tiles
    tile_calibration = tile_shower_codes(rng, CALIBRATION_CROSSINGS)
    params = random_params(rng, norm_scale, (32, 32), 300, 2000, tile_calibration)
    codes = tile_shower_codes(rng, 120)
    cases.append(("random_showers", add_anomaly_settings(params, codes), codes, tile_calibration, {}))

    # Small random weights on narrow cores
    core_calibration = narrow_core_codes(rng, CALIBRATION_CROSSINGS)
    params = random_params(rng, norm_scale, (12, 20), 300, 2000, core_calibration)
    codes = narrow_core_codes(rng, 90)
    cases.append(("narrow_core", add_anomaly_settings(params, codes), codes, core_calibration,
                  {"latency": 10, "align": 3}))
    return loss, cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--crossings", type=int, default=300)
    args = parser.parse_args()

    loss, cases = make_cases(crossings=args.crossings)
    print(f"training loss {loss:.5f}")
    for name, params, codes, _, placement in cases:
        write_case(args.out / name, params, codes, **placement)


if __name__ == "__main__":
    main()
