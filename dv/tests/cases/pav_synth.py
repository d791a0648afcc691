#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pav_synth.py
# Synthetic NV12 sequences for the top-level tests
# -----------------------------------------------------------------------------
import argparse
import sys

import numpy as np


# -----------------------------------------------------------------------------
# Textures
# -----------------------------------------------------------------------------
class Texture:
    """Band-limited texture that can be sampled at any real coordinate."""

    def __init__(self, seed, waves=48, blobs=24):
        rng = np.random.default_rng(seed)
        angle = rng.uniform(0.0, np.pi, waves)
        period = np.exp(rng.uniform(np.log(3.0), np.log(120.0), waves))
        self.wave_x = np.cos(angle) / period
        self.wave_y = np.sin(angle) / period
        self.wave_phase = rng.uniform(0.0, 2.0 * np.pi, waves)
        self.wave_gain = rng.uniform(4.0, 14.0, waves) * np.minimum(1.0, period / 12.0)
        self.blob_x = rng.uniform(-400.0, 2400.0, blobs)
        self.blob_y = rng.uniform(-300.0, 1400.0, blobs)
        self.blob_radius = rng.uniform(12.0, 90.0, blobs)
        self.blob_gain = rng.uniform(-60.0, 60.0, blobs)
        self.chroma_phase = rng.uniform(0.0, 2.0 * np.pi, 4)

    def luma(self, x, y):
        value = np.full(x.shape, 128.0)
        for index in range(len(self.wave_x)):
            value += self.wave_gain[index] * np.sin(
                2.0 * np.pi * (self.wave_x[index] * x + self.wave_y[index] * y)
                + self.wave_phase[index])
        for index in range(len(self.blob_x)):
            distance = np.hypot(x - self.blob_x[index], y - self.blob_y[index])
            value += self.blob_gain[index] / (1.0 + np.exp(np.minimum((distance - self.blob_radius[index]) / 2.0, 60.0)))
        return value

    def chroma(self, x, y, component):
        phase = self.chroma_phase[2 * component:2 * component + 2]
        return (128.0 + 40.0 * np.sin(x / 37.0 + phase[0]) * np.cos(y / 29.0 + phase[1])
                + 20.0 * np.sin((x + y) / 11.0 + phase[0] * 3.0))


def to_bytes(values):
    return np.clip(np.rint(values), 0, 255).astype(np.uint8)


def nv12(luma, cb, cr):
    height, width = luma.shape
    chroma = np.empty((height // 2, width), np.uint8)
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    return luma.tobytes() + chroma.tobytes()


# -----------------------------------------------------------------------------
# Moving camera: sub-sample pan and small rotation about the picture centre
# -----------------------------------------------------------------------------
def camera_frame(texture, width, height, shift_x, shift_y, angle_degrees, noise, rng):
    angle = np.radians(angle_degrees)
    cos_a, sin_a = np.cos(angle), np.sin(angle)
    centre_x, centre_y = width / 2.0, height / 2.0

    def sample(step, offset, plane):
        rows, columns = np.mgrid[0:height // step, 0:width // step].astype(np.float64)
        x = columns * step + offset - centre_x
        y = rows * step + offset - centre_y
        world_x = cos_a * x - sin_a * y + centre_x + shift_x
        world_y = sin_a * x + cos_a * y + centre_y + shift_y
        if plane < 0:
            return texture.luma(world_x, world_y)
        return texture.chroma(world_x, world_y, plane)

    luma = sample(1, 0.0, -1)
    if noise:
        luma = luma + rng.normal(0.0, noise, luma.shape)
    return nv12(to_bytes(luma), to_bytes(sample(2, 0.5, 0)), to_bytes(sample(2, 0.5, 1)))


def camera_sequence(args):
    texture = Texture(args.seed)
    rng = np.random.default_rng(args.seed + 1)
    frames = []
    for index in range(args.frames):
        frames.append(camera_frame(texture, args.width, args.height, args.pan_x * index,
                                   args.pan_y * index, args.rotate * index, args.noise, rng))
    return frames


# -----------------------------------------------------------------------------
# Scene cut: a second camera on its own texture takes over at frame CUT
# -----------------------------------------------------------------------------
def cut_sequence(args):
    before = Texture(args.seed)
    after = Texture(args.after_seed)
    rng = np.random.default_rng(args.seed + 1)
    frames = []
    for index in range(args.frames):
        if index < args.cut:
            frames.append(camera_frame(before, args.width, args.height, args.pan_x * index,
                                       args.pan_y * index, args.rotate * index, args.noise, rng))
        else:
            step = index - args.cut
            frames.append(camera_frame(after, args.width, args.height, args.after_pan_x * step,
                                       args.after_pan_y * step, args.after_rotate * step,
                                       args.after_noise, rng))
    return frames


# -----------------------------------------------------------------------------
# Shifts past the edges: each frame is the previous one moved by a whole-sample
# vector with edge repetition, which is what a decoder predicts from
# -----------------------------------------------------------------------------
def edge_sequence(args):
    texture = Texture(args.seed)
    rows, columns = np.mgrid[0:args.height, 0:args.width].astype(np.float64)
    luma = to_bytes(texture.luma(columns, rows))
    rows, columns = np.mgrid[0:args.height // 2, 0:args.width // 2].astype(np.float64)
    cb = to_bytes(texture.chroma(2 * columns + 0.5, 2 * rows + 0.5, 0))
    cr = to_bytes(texture.chroma(2 * columns + 0.5, 2 * rows + 0.5, 1))
    vectors = [(args.pan_x, args.pan_y), (-args.pan_x, -args.pan_y),
               (args.pan_x, -args.pan_y), (-args.pan_x, args.pan_y)]

    def moved(plane, vector_x, vector_y):
        height, width = plane.shape
        y = np.clip(np.arange(height) + vector_y, 0, height - 1)
        x = np.clip(np.arange(width) + vector_x, 0, width - 1)
        return plane[np.ix_(y, x)]

    frames = [nv12(luma, cb, cr)]
    for index in range(1, args.frames):
        vector_x, vector_y = vectors[(index - 1) % len(vectors)]
        luma = moved(luma, vector_x, vector_y)
        cb = moved(cb, vector_x // 2, vector_y // 2)
        cr = moved(cr, vector_x // 2, vector_y // 2)
        frames.append(nv12(luma, cb, cr))
    return frames


# -----------------------------------------------------------------------------
# Static texture in which some macroblocks become the extension of their left
# neighbour's last column: the left one stays a skip candidate, the right one
# is predicted best by intra 16x16 horizontal from its left neighbour
# -----------------------------------------------------------------------------
def skip_intra_sequence(args):
    texture = Texture(args.seed)
    rows, columns = np.mgrid[0:args.height, 0:args.width].astype(np.float64)
    luma = to_bytes(0.5 * (texture.luma(columns, rows) - 128.0) + 128.0)
    rows, columns = np.mgrid[0:args.height // 2, 0:args.width // 2].astype(np.float64)
    cb = to_bytes(texture.chroma(2 * columns + 0.5, 2 * rows + 0.5, 0))
    cr = to_bytes(texture.chroma(2 * columns + 0.5, 2 * rows + 0.5, 1))

    frames = [nv12(luma, cb, cr)]
    for index in range(1, args.frames):
        moved_luma, moved_cb, moved_cr = luma.copy(), cb.copy(), cr.copy()
        for row in range(args.height // 16):
            for column in range(1, args.width // 16):
                if (column + 2 * row + index) % 4 != 0:
                    continue
                top, left = 16 * row, 16 * column
                moved_luma[top:top + 16, left:left + 16] = moved_luma[top:top + 16, left - 1:left]
                for plane in (moved_cb, moved_cr):
                    plane[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = \
                        plane[top // 2:top // 2 + 8, left // 2 - 1:left // 2]
        frames.append(nv12(moved_luma, moved_cb, moved_cr))
    return frames


# -----------------------------------------------------------------------------
# Uniform noise, the densest residual there is
# -----------------------------------------------------------------------------
def noise_sequence(args):
    rng = np.random.default_rng(args.seed)
    size = args.width * args.height * 3 // 2
    return [rng.integers(0, 256, size, dtype=np.uint8).tobytes() for _ in range(args.frames)]


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Write a synthetic raw NV12 sequence")
    parser.add_argument("kind", choices=["camera", "cut", "edges", "skipintra", "noise"])
    parser.add_argument("output")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pan-x", type=float, default=0.0)
    parser.add_argument("--pan-y", type=float, default=0.0)
    parser.add_argument("--rotate", type=float, default=0.0, help="degrees per frame")
    parser.add_argument("--noise", type=float, default=0.0, help="luma noise, standard deviation")
    parser.add_argument("--cut", type=int, default=0, help="first frame of the second scene")
    parser.add_argument("--after-seed", type=int, default=2)
    parser.add_argument("--after-pan-x", type=float, default=0.0)
    parser.add_argument("--after-pan-y", type=float, default=0.0)
    parser.add_argument("--after-rotate", type=float, default=0.0)
    parser.add_argument("--after-noise", type=float, default=0.0)
    args = parser.parse_args()
    if args.width % 2 or args.height % 2:
        sys.exit("width and height must be even")
    if args.kind == "edges":
        args.pan_x, args.pan_y = int(args.pan_x), int(args.pan_y)
        if args.pan_x % 2 or args.pan_y % 2:
            sys.exit("edge shifts must be even, so chroma moves by whole samples")

    generators = {"camera": camera_sequence, "cut": cut_sequence, "edges": edge_sequence,
                  "skipintra": skip_intra_sequence, "noise": noise_sequence}
    frames = generators[args.kind](args)
    with open(args.output, "wb") as output:
        for frame in frames:
            output.write(frame)


if __name__ == "__main__":
    main()
