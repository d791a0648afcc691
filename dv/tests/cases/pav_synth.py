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
# Quiet start: the top macroblock rows are flat grey and the rows below them a
# noisy moving camera, so most of a picture's bits fall in its last rows
# -----------------------------------------------------------------------------
def quiet_sequence(args):
    texture = Texture(args.seed)
    rng = np.random.default_rng(args.seed + 1)
    luma_rows = min(args.height, 16 * args.quiet_rows)
    frames = []
    for index in range(args.frames):
        frame = bytearray(camera_frame(texture, args.width, args.height, args.pan_x * index,
                                       args.pan_y * index, args.rotate * index, args.noise, rng))
        luma_bytes = args.width * args.height
        frame[0:args.width * luma_rows] = bytes([128]) * (args.width * luma_rows)
        frame[luma_bytes:luma_bytes + args.width * luma_rows // 2] = bytes([128]) * (args.width * luma_rows // 2)
        frames.append(bytes(frame))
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
# Static scene whose chroma changes in some macroblocks while every luma sample
# stays equal. Each changed macroblock moves Cb, Cr or both by its own offset,
# so some are rejected as skips on one component only.
# -----------------------------------------------------------------------------
def colour_sequence(args):
    texture = Texture(args.seed)
    rng = np.random.default_rng(args.seed + 1)
    rows, columns = np.mgrid[0:args.height, 0:args.width].astype(np.float64)
    luma = to_bytes(0.5 * (texture.luma(columns, rows) - 128.0) + 128.0)
    rows, columns = np.mgrid[0:args.height // 2, 0:args.width // 2].astype(np.float64)
    base = [texture.chroma(2 * columns + 0.5, 2 * rows + 0.5, component) for component in (0, 1)]
    width_mbs, height_mbs = args.width // 16, args.height // 16

    frames = [nv12(luma, to_bytes(base[0]), to_bytes(base[1]))]
    for index in range(1, args.frames):
        planes = [plane.copy() for plane in base]
        for row in range(height_mbs):
            for column in range(width_mbs):
                kind = (column + 3 * row + index) % 5
                if kind > 2:
                    continue
                offset = rng.uniform(3.0, 24.0) * rng.choice([-1.0, 1.0])
                top, left = 8 * row, 8 * column
                if kind in (0, 2):
                    planes[0][top:top + 8, left:left + 8] += offset
                if kind in (1, 2):
                    planes[1][top:top + 8, left:left + 8] -= offset
        frames.append(nv12(luma, to_bytes(planes[0]), to_bytes(planes[1])))
    return frames


# -----------------------------------------------------------------------------
# Background panned by a whole number of samples plus one half in each
# direction, with isolated macroblocks of one-sample stripes that move by the
# pan rounded as the integer skip check rounds it. The stripes then match the
# reference at the rounded skip vector, while their prediction at the
# half-sample skip vector is nearly flat. Each stripe area reaches past its
# macroblock on the sides that the rounded vector reads.
# -----------------------------------------------------------------------------
def stripe_sequence(args):
    texture = Texture(args.seed)
    rng = np.random.default_rng(args.seed + 1)
    shift_x, shift_y = int(np.floor(args.pan_x)), int(np.floor(args.pan_y))
    if args.pan_x - shift_x != 0.5 or args.pan_y - shift_y != 0.5:
        sys.exit("stripes need a pan of a whole number of samples plus one half")
    rounded_x, rounded_y = shift_x + 1, shift_y + 1
    span = 4 * (args.width + args.height)
    column_values = rng.uniform(-30.0, 30.0, span)
    row_values = rng.uniform(-30.0, 30.0, span)
    sign = np.where(np.arange(span) % 2 == 0, 1.0, -1.0)
    width_mbs, height_mbs = args.width // 16, args.height // 16
    areas = [(row, column) for row in range(1, height_mbs) for column in range(1, width_mbs - 1)
             if (column + 2 * row) % 5 == 0 and row % 2 == 1]

    frames = []
    for index in range(args.frames):
        rows, columns = np.mgrid[0:args.height, 0:args.width].astype(np.float64)
        luma = texture.luma(columns + args.pan_x * index, rows + args.pan_y * index)
        for row, column in areas:
            top, left = 16 * row + min(rounded_y, 0), 16 * column + min(rounded_x, 0)
            height, width = 16 + abs(rounded_y), 16 + abs(rounded_x)
            ys = np.arange(top, top + height) + rounded_y * index + span // 2
            xs = np.arange(left, left + width) + rounded_x * index + span // 2
            area = (128.0 + 45.0 * sign[xs][np.newaxis, :] + 35.0 * sign[ys][:, np.newaxis]
                    + column_values[xs][np.newaxis, :] + row_values[ys][:, np.newaxis])
            luma[top:top + height, left:left + width] = area
        half_rows, half_columns = np.mgrid[0:args.height // 2, 0:args.width // 2].astype(np.float64)
        chroma = [texture.chroma(2 * half_columns + 0.5 + args.pan_x * index,
                                 2 * half_rows + 0.5 + args.pan_y * index, component) for component in (0, 1)]
        for row, column in areas:
            top, left = 8 * row - 1, 8 * column - 1
            for plane in chroma:
                plane[top:top + 10, left:left + 10] = 128.0
        frames.append(nv12(to_bytes(luma), to_bytes(chroma[0]), to_bytes(chroma[1])))
    return frames


# -----------------------------------------------------------------------------
# Uniform noise, the densest residual there is
# -----------------------------------------------------------------------------
def noise_sequence(args):
    rng = np.random.default_rng(args.seed)
    size = args.width * args.height * 3 // 2
    return [rng.integers(0, 256, size, dtype=np.uint8).tobytes() for _ in range(args.frames)]


# -----------------------------------------------------------------------------
# Intra 4x4 textures: regions of 2x2 macroblocks, each a fine one-dimensional
# texture laid along one prediction direction, so that every direction of
# clause 8.3.1.2 has a region that only its own 4x4 mode predicts well
# -----------------------------------------------------------------------------
# Coefficients (a, b) of the texture f(a * x + b * y) of each direction. Kind 0
# is vertical stripes beside horizontal ones in every macroblock, kind 1 is
# text, and kind 2 a smooth ramp that intra 16x16 codes best.
DIRECTION_STEPS = {3: (1, 1), 4: (1, -1), 5: (2, -1), 6: (-1, 2), 7: (2, 1), 8: (1, 2)}

# Region kinds by region row and column; the picture edges and the last column
# get the directions whose samples are missing there
DIRECTION_LAYOUT = [[8, 0, 3, 4, 5, 6, 7],
                    [3, 1, 2, 8, 0, 1, 3],
                    [7, 4, 5, 6, 2, 8, 7]]


def line_texture(rng, length, amplitude):
    values = rng.uniform(-1.0, 1.0, length + 2)
    smooth = (values[:-2] + 2.0 * values[1:-1] + values[2:]) / 4.0
    return 128.0 + amplitude * smooth / np.max(np.abs(smooth))


def glyph_plane(rng, height, width, ink, paper, top=1, cell=2):
    """Random glyphs of bars and diagonals on a 5x7 grid of cells, 2-sample gaps."""
    plane = np.full((height, width), float(paper))
    pitch_x, pitch_y = 5 * cell + 2, 7 * cell + 2
    for line_top in range(top, height, pitch_y):
        for glyph_left in range(1, width, pitch_x):
            grid = np.zeros((7, 5), bool)
            for _ in range(rng.integers(2, 5)):
                stroke = rng.integers(0, 4)
                if stroke == 0:
                    grid[rng.integers(0, 7), :] = True
                elif stroke == 1:
                    grid[:, rng.integers(0, 5)] = True
                elif stroke == 2:
                    for step in range(5):
                        grid[step, step] = True
                else:
                    for step in range(5):
                        grid[step + 2, 4 - step] = True
            glyph = np.kron(grid, np.ones((cell, cell), bool))
            bottom = min(height, line_top + glyph.shape[0])
            right = min(width, glyph_left + glyph.shape[1])
            region = plane[line_top:bottom, glyph_left:right]
            region[glyph[:bottom - line_top, :right - glyph_left]] = ink
    return plane


def direction_patch(rng, kind, left, top, width, height):
    rows, columns = np.mgrid[top:top + height, left:left + width]
    if kind in DIRECTION_STEPS:
        step_x, step_y = DIRECTION_STEPS[kind]
        position = step_x * columns + step_y * rows
        offset = position.min()
        texture = line_texture(rng, int(position.max() - offset) + 1, 70.0)
        return texture[position - offset]
    if kind == 0:
        vertical = line_texture(rng, width, 70.0)[columns - left]
        horizontal = line_texture(rng, height, 70.0)[rows - top]
        return np.where(columns % 16 < 8, vertical, horizontal)
    if kind == 1:
        return glyph_plane(rng, height, width, 30, 220)
    return 60.0 + 0.8 * (columns - left) + 0.5 * (rows - top) + rng.normal(0.0, 0.7, rows.shape)


def direction_luma(rng, width, height):
    luma = np.zeros((height, width))
    for region_row in range((height + 31) // 32):
        for region_column in range((width + 31) // 32):
            layout_row = DIRECTION_LAYOUT[region_row % len(DIRECTION_LAYOUT)]
            kind = layout_row[region_column % len(layout_row)]
            top, left = 32 * region_row, 32 * region_column
            patch_height, patch_width = min(32, height - top), min(32, width - left)
            luma[top:top + patch_height, left:left + patch_width] = direction_patch(
                rng, kind, left, top, patch_width, patch_height)
    return luma


def flat_chroma(width, height, phase):
    rows, columns = np.mgrid[0:height // 2, 0:width // 2].astype(np.float64)
    return to_bytes(128.0 + 30.0 * np.sin(columns / 9.0 + phase) * np.cos(rows / 7.0 + phase))


def shifted(plane, shift_x, shift_y):
    height, width = plane.shape
    y = np.clip(np.arange(height) + shift_y, 0, height - 1)
    x = np.clip(np.arange(width) + shift_x, 0, width - 1)
    return plane[np.ix_(y, x)]


# Later frames pan by whole samples, and a diagonal set of macroblocks gets new
# directional texture that the reference does not hold, so that intra 4x4
# macroblocks sit beside inter ones
def direction_sequence(args):
    rng = np.random.default_rng(args.seed)
    luma = direction_luma(rng, args.width, args.height)
    cb, cr = flat_chroma(args.width, args.height, 0.3), flat_chroma(args.width, args.height, 1.9)
    frames = [nv12(to_bytes(luma), cb, cr)]
    for index in range(1, args.frames):
        luma = shifted(luma, int(args.pan_x), int(args.pan_y))
        current = luma.copy()
        for row in range((args.height + 15) // 16):
            for column in range((args.width + 15) // 16):
                if (column + 2 * row + index) % 5 != 0:
                    continue
                top, left = 16 * row, 16 * column
                patch_height, patch_width = min(16, args.height - top), min(16, args.width - left)
                kind = int(rng.choice([0, 3, 4, 5, 6, 7, 8]))
                current[top:top + patch_height, left:left + patch_width] = direction_patch(
                    rng, kind, left, top, patch_width, patch_height)
        frames.append(nv12(to_bytes(current), cb, cr))
    return frames


# Text that scrolls up by a few rows a frame, with some glyphs retyped in
# place in every later frame
def text_sequence(args):
    rng = np.random.default_rng(args.seed)
    scroll = int(args.pan_y)
    page = glyph_plane(rng, args.height + scroll * args.frames, args.width, 30, 220)
    cb, cr = flat_chroma(args.width, args.height, 0.7), flat_chroma(args.width, args.height, 2.3)
    frames = []
    for index in range(args.frames):
        luma = page[scroll * index:scroll * index + args.height].copy()
        if index > 0:
            retyped = glyph_plane(rng, args.height, args.width, 30, 220, top=5)
            for column in range(16 * index, args.width, 48):
                luma[:, column:column + 12] = retyped[:, column:column + 12]
        frames.append(nv12(to_bytes(luma), cb, cr))
    return frames


# -----------------------------------------------------------------------------
# Macroblock checkerboard of black and white, with Cb and Cr at opposite
# extremes. The chroma checkerboard is inverted every frame while the luma
# stays, so the intra and the inter prediction of chroma are always the
# opposite colour and the chroma DC levels are as large as they can be.
# -----------------------------------------------------------------------------
def checker_sequence(args):
    rows, columns = np.mgrid[0:args.height, 0:args.width]
    chroma_rows, chroma_columns = np.mgrid[0:args.height // 2, 0:args.width // 2]
    frames = []
    for index in range(args.frames):
        luma = ((rows // 16 + columns // 16) % 2) * 255
        cb = ((chroma_rows // 8 + chroma_columns // 8 + index) % 2) * 255
        frames.append(nv12(luma.astype(np.uint8), cb.astype(np.uint8), (255 - cb).astype(np.uint8)))
    return frames


# -----------------------------------------------------------------------------
# Textured picture with uniform noise in chosen macroblocks, which exceed the
# I_PCM limit under CABAC while their neighbours stay far below it
# -----------------------------------------------------------------------------
def noise_patch_sequence(args):
    texture = Texture(args.seed)
    rng = np.random.default_rng(args.seed + 1)
    frames = []
    for index in range(args.frames):
        shift = args.pan_x * index
        rows, columns = np.mgrid[0:args.height, 0:args.width].astype(np.float64)
        luma = to_bytes(0.25 * (texture.luma(columns + shift, rows) - 128.0) + 128.0)
        rows, columns = np.mgrid[0:args.height // 2, 0:args.width // 2].astype(np.float64)
        cb = to_bytes(texture.chroma(2 * columns + 0.5 + shift, 2 * rows + 0.5, 0))
        cr = to_bytes(texture.chroma(2 * columns + 0.5 + shift, 2 * rows + 0.5, 1))
        for row in range(args.height // 16):
            for column in range(args.width // 16):
                if (3 * column + row + index) % 5 != 2:
                    continue
                top, left = 16 * row, 16 * column
                luma[top:top + 16, left:left + 16] = rng.integers(0, 256, (16, 16))
                cb[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = rng.integers(0, 256, (8, 8))
                cr[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = rng.integers(0, 256, (8, 8))
        frames.append(nv12(luma, cb, cr))
    return frames


# -----------------------------------------------------------------------------
# Macroblocks of chosen kinds, one letter each in a layout, row by row:
#   f  flat grey, static
#   t  static texture
#   p  texture panning by (2, 1) samples per frame
#   m  fixed noise panning by (-3, 2) samples per frame, with fresh noise added
#   n  fresh uniform noise in every frame
#   g  flat grey with fresh Gaussian noise in every frame
#   r  one plane across the picture, of another slope and with fresh Gaussian
#      noise in every frame
#   z  a 4x4 tile added once more in every frame, so that every 4x4 block has
#      the same residual and CABAC adds cabac_zero_words at QP 0
# At QP 0 the kinds m, n and r pass the I_PCM limit under CABAC as inter,
# intra 4x4 and intra 16x16 macroblocks
# -----------------------------------------------------------------------------
TILE = np.array([[-1, -1, 0, -1], [-1, 0, -3, -3], [2, -3, -2, 5], [-2, 1, -2, 5]])

MIX_LAYOUTS = {
    "mix": ["rrrtntgt",
            "rrrnntft",
            "rrrmpmmm",
            "fffmffmm",
            "ttffffpp",
            "tnttfftt"],
    "tile": ["zzzzzzzz",
             "zzznzzzz",
             "zzzzzzmz",
             "zzzzzzzz"],
}


def mix_sequence(args):
    layout = MIX_LAYOUTS[args.layout]
    if args.width != 16 * len(layout[0]) or args.height != 16 * len(layout):
        sys.exit("the layout does not fit the picture size")
    texture = Texture(args.seed)
    rng = np.random.default_rng(args.seed + 1)
    field = rng.integers(0, 256, (args.height + 64, args.width + 64)).astype(np.float64)
    frames = []
    for index in range(args.frames):
        rows, columns = np.mgrid[0:args.height, 0:args.width].astype(np.float64)
        still = 0.25 * (texture.luma(columns, rows) - 128.0) + 128.0
        panned = 0.25 * (texture.luma(columns + 2 * index, rows + index) - 128.0) + 128.0
        field_rows = (np.arange(args.height) + 32 - 2 * index) % field.shape[0]
        field_columns = (np.arange(args.width) + 32 + 3 * index) % field.shape[1]
        moving = field[np.ix_(field_rows, field_columns)] + rng.normal(0.0, args.noise, (args.height, args.width))
        fresh = rng.integers(0, 256, (args.height, args.width)).astype(np.float64)
        grain = 128.0 + rng.normal(0.0, 24.0, (args.height, args.width))
        plane = (128.0 + (3.0 - index) * (columns - 24.0) + (1.5 + index) * (rows - 24.0)
                 + rng.normal(0.0, args.plane_noise, rows.shape))
        tiled = 128.0 + (index + 1) * TILE[rows.astype(int) % 4, columns.astype(int) % 4]
        sources = {"f": np.full((args.height, args.width), 128.0), "t": still, "p": panned, "m": moving,
                   "n": fresh, "g": grain, "r": plane, "z": tiled}
        luma = np.empty((args.height, args.width))
        cb = np.empty((args.height // 2, args.width // 2))
        cr = np.empty_like(cb)
        for row, kinds in enumerate(layout):
            for column, kind in enumerate(kinds):
                top, left = 16 * row, 16 * column
                block = sources[kind][top:top + 16, left:left + 16]
                luma[top:top + 16, left:left + 16] = block
                chroma_rows, chroma_columns = np.mgrid[top // 2:top // 2 + 8, left // 2:left // 2 + 8]
                if kind in "ft":
                    cb[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = 128.0
                    cr[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = 128.0
                elif kind == "z":
                    cb[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = (
                        128 + (index + 1) * TILE[chroma_columns % 4, chroma_rows % 4])
                    cr[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = (
                        128 + (index + 1) * TILE[chroma_columns % 4, chroma_rows % 4])
                else:
                    cb[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = block[0::2, 0::2]
                    cr[top // 2:top // 2 + 8, left // 2:left // 2 + 8] = block[1::2, 1::2]
        frames.append(nv12(to_bytes(luma), to_bytes(cb), to_bytes(cr)))
    return frames


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Write a synthetic raw NV12 sequence")
    parser.add_argument("kind", choices=["camera", "cut", "edges", "skipintra", "noise", "directions",
                                         "text", "colour", "stripes", "checker", "noisepatch", "quiet", "mix"])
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
    parser.add_argument("--quiet-rows", type=int, default=0, help="flat macroblock rows at the top")
    parser.add_argument("--plane-noise", type=float, default=6.0, help="noise of the plane kind of mix")
    parser.add_argument("--layout", default="mix", choices=sorted(MIX_LAYOUTS), help="macroblock kinds")
    args = parser.parse_args()
    if args.width % 2 or args.height % 2:
        sys.exit("width and height must be even")
    if args.kind == "edges":
        args.pan_x, args.pan_y = int(args.pan_x), int(args.pan_y)
        if args.pan_x % 2 or args.pan_y % 2:
            sys.exit("edge shifts must be even, so chroma moves by whole samples")

    generators = {"camera": camera_sequence, "cut": cut_sequence, "edges": edge_sequence,
                  "skipintra": skip_intra_sequence, "noise": noise_sequence, "directions": direction_sequence,
                  "text": text_sequence, "colour": colour_sequence, "stripes": stripe_sequence,
                  "checker": checker_sequence, "noisepatch": noise_patch_sequence,
                  "quiet": quiet_sequence, "mix": mix_sequence}
    frames = generators[args.kind](args)
    with open(args.output, "wb") as output:
        for frame in frames:
            output.write(frame)


if __name__ == "__main__":
    main()
