"""Integer, floating-point and ONNX forms of the Shoreline-AE encoder."""

import numpy as np

NUM_CHANNELS = 48
NUM_TILES = 3
NUM_FILTERS = 8
NUM_CONV = NUM_TILES * NUM_FILTERS
NUM_ACT = NUM_CONV * 4
NUM_LATENT = 16


# CHANNEL CODE
def decode_code(code):
    code = np.asarray(code, dtype=np.int64)
    exponent = code >> 4
    mantissa = code & 0xF
    return np.where(exponent == 0, mantissa * 8, (16 + mantissa) << (exponent + 2))


def encode_value(value):
    """Largest code whose decoded value does not exceed value."""
    table = decode_code(np.arange(256))
    order = np.argsort(table, kind="stable")
    index = np.searchsorted(table[order], np.asarray(value), side="right") - 1
    return order[np.clip(index, 0, 255)].astype(np.int64)


# FEATURES
def reciprocal(mantissa):
    """14-bit reciprocal at the middle of the 12-bit mantissa interval, rounded."""
    odd = 2 * mantissa + 1
    return ((1 << 27) + odd) // (2 * odd)


def features_int(codes, scale):
    """Exact features of one crossing, as the specification defines them."""
    codes = np.asarray(codes, dtype=np.int64)
    values = decode_code(codes)
    total = int(values.sum())
    if total == 0:
        return np.zeros(NUM_CHANNELS, dtype=np.int64)
    lead = total.bit_length() - 1
    mantissa = total >> (lead - 11) if lead >= 11 else total << (11 - lead)
    exponent = codes >> 4
    unit = np.where(exponent == 0, codes & 0xF, 16 + (codes & 0xF))
    power = np.where(exponent == 0, 3, exponent + 2)
    product = unit * reciprocal(mantissa)
    shift = lead + 14 - power - scale
    rounded = (product + (np.int64(1) << np.maximum(shift - 1, 0))) >> np.maximum(shift, 0)
    widened = product << np.maximum(-shift, 0)
    return np.minimum(np.where(shift >= 1, rounded, widened), 255)


def features_float(codes, scale):
    values = decode_code(codes).astype(np.float64)
    total = values.sum()
    if total == 0:
        return np.zeros(NUM_CHANNELS)
    return np.minimum(values * 2.0**scale / total, 255.0)


# NETWORK
def tile_images(features):
    """Features (..., 48) to images (..., 3, 4, 4)."""
    return np.asarray(features).reshape(*np.shape(features)[:-1], NUM_TILES, 4, 4)


def conv_sums(features, conv_weight):
    """Convolution accumulators, shape (..., 24, 4) with position j = 2*oy + ox."""
    images = tile_images(features)
    padded = np.zeros(images.shape[:-2] + (5, 5), dtype=images.dtype)
    padded[..., :4, :4] = images
    out = np.zeros(images.shape[:-3] + (NUM_CONV, 4), dtype=np.result_type(images, conv_weight))
    for tile in range(NUM_TILES):
        for position in range(4):
            oy, ox = divmod(position, 2)
            window = padded[..., tile, 2 * oy:2 * oy + 3, 2 * ox:2 * ox + 3]
            for filt in range(NUM_FILTERS):
                weight = conv_weight[tile, filt]
                out[..., NUM_FILTERS * tile + filt, position] = (window * weight).sum(axis=(-2, -1))
    return out


def rshift_round(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def requant_int(acc, bias, shift, top):
    return np.minimum(rshift_round(np.maximum(acc + bias, 0), shift), top)


def requant_float(acc, bias, shift, top):
    return np.minimum(np.maximum(acc + bias, 0.0) / 2.0**shift, float(top))


def encode_int(codes, params):
    """Exact integer encoder: features, convolution sums, activations, dense sums, latents."""
    feats = features_int(codes, params["norm_scale"])
    conv = conv_sums(feats, params["conv_weight"])
    act = requant_int(conv, params["conv_bias"][:, None], params["conv_shift"], 255).reshape(-1)
    dense = params["dense_weight"].astype(np.int64) @ act
    latent = requant_int(dense, params["dense_bias"], params["dense_shift"], 511)
    return feats, conv, act, dense, latent


def network_float(features, params):
    """Float64 network over the integer weights, rounded only at the latent code."""
    conv = conv_sums(features, params["conv_weight"].astype(np.float64))
    act = requant_float(conv, params["conv_bias"][:, None], params["conv_shift"], 255).reshape(-1)
    dense = params["dense_weight"].astype(np.float64) @ act
    return np.floor(requant_float(dense, params["dense_bias"], params["dense_shift"], 511) + 0.5)


def encode_float(codes, params):
    """The network in float64 from the channel values, with no table or feature rounding."""
    return network_float(features_float(codes, params["norm_scale"]), params)


# ONNX
def onnx_models(params):
    """ConvInteger and MatMulInteger graphs over the integer weights."""
    import onnx
    from onnx import TensorProto, helper, numpy_helper

    conv_w = params["conv_weight"].reshape(NUM_CONV, 1, 3, 3).astype(np.int8)
    conv_node = helper.make_node(
        "ConvInteger", ["x", "w"], ["y"], group=NUM_TILES, strides=[2, 2], pads=[0, 0, 1, 1]
    )
    conv_graph = helper.make_graph(
        [conv_node],
        "conv",
        [helper.make_tensor_value_info("x", TensorProto.UINT8, [None, NUM_TILES, 4, 4])],
        [helper.make_tensor_value_info("y", TensorProto.INT32, [None, NUM_CONV, 2, 2])],
        [numpy_helper.from_array(conv_w, "w")],
    )
    dense_w = params["dense_weight"].T.astype(np.int8)
    dense_node = helper.make_node("MatMulInteger", ["a", "w"], ["z"])
    dense_graph = helper.make_graph(
        [dense_node],
        "dense",
        [helper.make_tensor_value_info("a", TensorProto.UINT8, [None, NUM_ACT])],
        [helper.make_tensor_value_info("z", TensorProto.INT32, [None, NUM_LATENT])],
        [numpy_helper.from_array(dense_w, "w")],
    )
    opset = [helper.make_opsetid("", 13)]
    models = []
    for graph in (conv_graph, dense_graph):
        model = helper.make_model(graph, opset_imports=opset)
        onnx.checker.check_model(model)
        models.append(model.SerializeToString())
    return models
