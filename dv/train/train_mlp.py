#!/usr/bin/env python3
import argparse
import itertools
import sys

import numpy as np

WIN = 5
HIDDEN = [16]
INSH = 2
UNIT = 64.0  # constellation unit A at DEC_SHIFT 6
EPOCHS = 60
BATCH = 256
SEED = 1
CALIBRATION = 65536  # training symbols that choose the INT8 scales


# DATA
def load(path):
    raw = np.fromfile(path, dtype="<f8").reshape(-1, 8)
    return raw[:, :4], raw[:, 4:]


def windows(v):
    half = (WIN - 1) // 2
    padded = np.vstack([np.zeros((half, 4)), v, np.zeros((half, 4))])
    return np.hstack([padded[s : s + len(v)] for s in range(WIN)])


def snr_db(v, target):
    gain = np.sum(v * target) / np.sum(target * target)
    error = v - gain * target
    return 10.0 * np.log10(gain * gain * np.sum(target * target) / np.sum(error * error))


# FLOAT NETWORK
def forward(params, x):
    activations = [x]
    for layer, (weights, bias) in enumerate(params):
        x = x @ weights.T + bias
        if layer < len(params) - 1:
            x = np.maximum(x, 0.0)
        activations.append(x)
    return x, activations


def train(x, y, rng):
    params = []
    fanin = x.shape[1]
    for width in HIDDEN + [4]:
        scale = np.sqrt(2.0 / fanin) if width != 4 else 0.1 * np.sqrt(1.0 / fanin)
        params.append([rng.normal(0.0, scale, (width, fanin)), np.full(width, 0.1 if width != 4 else 0.0)])
        fanin = width
    moment = [[np.zeros_like(p) for p in layer] for layer in params]
    second = [[np.zeros_like(p) for p in layer] for layer in params]
    step = 0
    for epoch in range(EPOCHS):
        rate = 4e-3 * (0.5 ** (epoch // (EPOCHS // 4)))
        order = rng.permutation(len(x))
        for start in range(0, len(x) - BATCH + 1, BATCH):
            batch = order[start : start + BATCH]
            out, activations = forward(params, x[batch])
            delta = 2.0 * (out - y[batch]) / (BATCH * UNIT * UNIT)
            grads = []
            for layer in reversed(range(len(params))):
                grads.append([delta.T @ activations[layer], delta.sum(axis=0)])
                if layer > 0:
                    delta = (delta @ params[layer][0]) * (activations[layer] > 0.0)
            grads.reverse()
            step += 1

            # Adam
            for layer in range(len(params)):
                for i in range(2):
                    grad = grads[layer][i]
                    moment[layer][i] = 0.9 * moment[layer][i] + 0.1 * grad
                    second[layer][i] = 0.999 * second[layer][i] + 0.001 * grad * grad
                    corrected = moment[layer][i] / (1.0 - 0.9**step)
                    scale = np.sqrt(second[layer][i] / (1.0 - 0.999**step)) + 1e-8
                    params[layer][i] = params[layer][i] - rate * corrected / scale
    return params


# INT8 NETWORK
def rnd(x, shift):
    return x if shift == 0 else (x + (1 << (shift - 1))) >> shift


def sat(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def quantize(params, x_float, offsets):
    """Power-of-two scales: weights fill INT8, activations hold the 99.99th percentile times 2^-offset."""
    _, activations = forward(params, x_float)
    exp_in = 0
    layers = []
    for layer, (weights, bias) in enumerate(params):
        exp_weight = int(np.floor(np.log2(127.0 / np.max(np.abs(weights)))))
        if layer < len(params) - 1:
            peak = np.percentile(activations[layer + 1], 99.99)
            exp_out = int(np.floor(np.log2(127.0 / peak))) + offsets[layer]
        else:
            exp_out = 0
        shift = exp_weight + exp_in - exp_out
        if not 0 <= shift < 32:
            sys.exit(f"shift of layer {layer + 1} out of range: {shift}")
        layers.append(
            {
                "w": np.round(weights * 2.0**exp_weight).astype(np.int64),
                "b": np.round(bias * 2.0 ** (exp_weight + exp_in)).astype(np.int64),
                "shift": shift,
            }
        )
        exp_in = exp_out
    return layers


def equalize(params):
    """Rescale each hidden neuron so that its input and output weights share one range.

    ReLU commutes with a positive scale, so the float function is unchanged while
    the per-layer power-of-two scales lose less precision."""
    params = [[weights.copy(), bias.copy()] for weights, bias in params]
    for layer in range(len(params) - 1):
        into, out = params[layer], params[layer + 1]
        range_in = np.max(np.abs(into[0]), axis=1)
        range_out = np.max(np.abs(out[0]), axis=0)
        scale = np.sqrt(range_out / np.maximum(range_in, 1e-12))
        into[0] *= scale[:, None]
        into[1] *= scale
        out[0] /= scale[None, :]
    return params


def calibrate(params, v, y):
    """Pick the activation scales with the least error on training data."""
    x_float = windows(v / 2.0**INSH)
    best = None
    for offsets in itertools.product((-1, 0, 1), repeat=len(HIDDEN)):
        net = quantize(params, x_float, offsets)
        error = np.mean((forward_int(net, v) - y) ** 2)
        if best is None or error < best[0]:
            best = (error, net)
    return best[1]


def forward_int(net, v):
    q = sat(rnd(np.round(v).astype(np.int64), INSH), 8)
    x = windows(q.astype(np.float64)).astype(np.int64)
    for layer in net[:-1]:
        x = np.maximum(sat(rnd(x @ layer["w"].T + layer["b"], layer["shift"]), 8), 0)
    return sat(rnd(x @ net[-1]["w"].T + net[-1]["b"], net[-1]["shift"]), 12)


# BANK IMAGE
def tiles(weights):
    rows, cols = weights.shape
    padded = np.zeros((-(-rows // 4) * 4, -(-cols // 4) * 4), dtype=np.int64)
    padded[:rows, :cols] = weights
    for group in range(padded.shape[0] // 4):
        for chunk in range(padded.shape[1] // 4):
            yield padded[4 * group : 4 * group + 4, 4 * chunk : 4 * chunk + 4]


def bank_image(net):
    bank = np.zeros((64, 8), dtype=np.uint64)
    layer_tiles = [tile for layer in net for tile in tiles(layer["w"])]
    for t, tile in enumerate(layer_tiles):
        for out in range(4):
            lane = 0
            for inp in range(4):
                lane |= (int(tile[out, inp]) & 0xFF) << (8 * inp)
            bank[t >> 1, 4 * (t % 2) + out] = lane
    slots = list(range(len(net) - 1)) + [3]
    for slot, layer in zip(slots, net):
        for h, value in enumerate(layer["b"]):
            element = 32 * slot + h
            bank[48 + (element >> 3), element % 8] = int(value) & 0xFFFFFF
    return bank


def cost(widths):
    fanins = [4 * WIN] + widths[:-1]
    return 16 * sum(-(-f // 4) * -(-h // 4) for f, h in zip(fanins, widths))


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("hex")
    parser.add_argument("float")
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    v, target = load(args.data)
    split = int(0.8 * len(v)) // 4096 * 4096
    x = windows(v / 2.0**INSH)
    y = target - v

    params = equalize(train(x[:split], y[:split], rng))
    net = calibrate(params, v[:CALIBRATION], y[:CALIBRATION])
    held_v, held_t = v[split:], target[split:]
    float_corr, _ = forward(params, x[split:])
    int_corr = forward_int(net, held_v)
    linear = snr_db(held_v, held_t)
    float_snr = snr_db(held_v + float_corr, held_t)
    int_snr = snr_db(held_v + int_corr, held_t)
    macs = cost(HIDDEN + [4])
    shifts = [layer["shift"] for layer in net]
    print(f"held-out symbols {len(held_v)}: linear {linear:.2f} dB, float {float_snr:.2f} dB, INT8 {int_snr:.2f} dB")
    print(f"shape W {WIN} hidden {HIDDEN}, {macs} MACs, shifts {shifts}, INSH {INSH}")
    if macs > 384:
        sys.exit("shape over the mode-4 budget")

    shape0 = WIN | (len(HIDDEN) << 4)
    for layer, width in enumerate(HIDDEN):
        shape0 |= width << (8 * (layer + 1))
    shape1 = (shifts[-1] << 15) | (INSH << 24)
    for layer, shift in enumerate(shifts[:-1]):
        shape1 |= shift << (5 * layer)
    with open(args.hex, "w") as out:
        out.write("// Generated by dv/train/train_mlp.py: SHAPE0, SHAPE1, then bank word w lane i\n")
        out.write(f"{shape0:08x}\n{shape1:08x}\n")
        for word in bank_image(net).reshape(-1):
            out.write(f"{int(word):08x}\n")

    with open(args.float, "w") as out:
        out.write("# Generated by dv/train/train_mlp.py: float weights of the default mode-4 network\n")
        out.write(f"win {WIN} layers {len(HIDDEN)}\n")
        for width in HIDDEN:
            out.write(f"width {width} act 0\n")
        out.write(f"in_scale {2.0**-INSH!r}\n")
        for weights, bias in params:
            for row in weights:
                out.write(" ".join(f"{value:.9g}" for value in row) + "\n")
            out.write(" ".join(f"{value:.9g}" for value in bias) + "\n")


if __name__ == "__main__":
    main()
