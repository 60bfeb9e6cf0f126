"""Pattern library and correction table."""

import numpy as np

try:
    from . import knn_exact, light
except ImportError:
    import knn_exact
    import light

CELLS = 64
PHOTOPEAK_KEV = 511.0
LEVELS = (1, 2, 4, 8, 16)

_expected_libraries = {}


def pattern_coordinates(params, index):
    """Return (gx, gy, doi) of a pattern index or index array."""
    index = np.asarray(index)
    doi = index % params.doi_bins
    point = index // params.doi_bins
    return point % params.grid, point // params.grid, doi


def voxel_bounds(params):
    """Return the (LIB_DEPTH, 3) lower voxel corners and the voxel size in mm."""
    gx, gy, doi = pattern_coordinates(params, np.arange(params.lib_depth))
    size = np.array([params.grid_pitch, params.grid_pitch, params.doi_thickness])
    return np.stack([gx, gy, doi], axis=1) * size, size


def _mask_or_none(params, mask):
    if mask is None:
        return np.zeros(params.n_ch, dtype=bool)
    mask = np.asarray(mask, dtype=bool)
    if mask.shape != (params.n_ch,):
        raise ValueError(f"mask must have {params.n_ch} entries")
    return mask


def _quantize(share, mask):
    value = np.minimum(255.0, np.floor(512.0 * share + 0.5))
    return np.where(mask, 0.0, value).astype(np.uint8)


def build_library(params, rng=None, mask=None, n_events=None, chunk=256, steps=5):
    """Return the (LIB_DEPTH, N_CH) u8 library for a mask.

    Without n_events the mean share is taken over a grid of points in the
    voxel with no draw, because Poisson counts split multinomially and the
    expected share of a channel at a point is then exactly its light share.
    """
    mask = _mask_or_none(params, mask)
    key = (params, mask.tobytes(), steps)
    if n_events is None and key in _expected_libraries:
        return _expected_libraries[key].copy()
    corner, size = voxel_bounds(params)
    library = np.zeros((params.lib_depth, params.n_ch), dtype=np.uint8)
    if n_events is None:
        grid = (np.arange(steps) + 0.5) / steps
        offset = np.stack(np.meshgrid(grid, grid, grid, indexing="ij"), axis=-1).reshape(-1, 3)
        per_voxel = len(offset)
    else:
        per_voxel = n_events

    for start in range(0, params.lib_depth, chunk):
        stop = min(params.lib_depth, start + chunk)
        count = stop - start

        # Place points in each voxel
        if n_events is None:
            points = corner[start:stop, None, :] + offset[None] * size
        else:
            points = corner[start:stop, None, :] + rng.random((count, n_events, 3)) * size
        points = points.reshape(-1, 3)
        light_mean = light.expected_photons(params, points, np.full(len(points), PHOTOPEAK_KEV))
        photons = light_mean if n_events is None else rng.poisson(light_mean).astype(np.float64)

        # Normalize over unmasked channels
        photons[:, mask] = 0.0
        total = photons.sum(axis=1, keepdims=True)
        share = np.divide(photons, total, out=np.zeros_like(photons), where=total > 0)
        library[start:stop] = _quantize(share.reshape(count, per_voxel, -1).mean(axis=1), mask)

    # Keep the drawless library, because the correction table builder needs it again
    if n_events is None:
        _expected_libraries[key] = library.copy()
    return library


def pattern_stride(params):
    """Return the pattern pitch in bytes on the load port (a power of two)."""
    stride = 8
    while stride < params.n_ch:
        stride *= 2
    return stride


def library_words(params, library):
    """Return the library as (LIB_DEPTH, PAT_STRIDE/8) little-endian uint64 load words."""
    stride = pattern_stride(params)
    padded = np.zeros((library.shape[0], stride), dtype=np.uint8)
    padded[:, :library.shape[1]] = library
    return padded.view("<u8")


def time_offsets(params, rng=None, spread=0):
    """Return the int16 time offset per pattern, uniform in +-spread TDC LSB."""
    if spread == 0:
        return np.zeros(params.lib_depth, dtype=np.int16)
    return rng.integers(-spread, spread + 1, params.lib_depth).astype(np.int16)


def offset_words(offsets):
    """Return one load word per time offset, two's complement in bits 15:0."""
    return [int(value) & 0xFFFF for value in np.asarray(offsets, dtype=np.int64)]


def ideal_module(params, gain_nominal=1.6):
    """Return a module with nominal gain and no pedestal, noise or skew."""
    zeros = np.zeros(params.n_ch)
    return light.Module(params, np.full(params.n_ch, gain_nominal), zeros.astype(np.int64),
                        zeros.astype(np.int64), gain_nominal, 0.0, 0.0)


def calibrated_charges(module, raw, mask):
    """Return the calibrated charges through the module's own tables."""
    pedestal = module.pedestal_table().astype(np.int64)
    difference = np.maximum(np.asarray(raw, dtype=np.int64) - pedestal, 0)
    value = (difference * module.gain_table().astype(np.int64) + (1 << 14)) >> 15
    return np.where(mask, 0, np.minimum(value, light.CHARGE_MAX))


def _call_cells(cell_fn, charges, batched):
    if batched:
        cell_x, cell_y = cell_fn(charges)
        return np.asarray(cell_x, dtype=np.int64), np.asarray(cell_y, dtype=np.int64)
    cells = np.array([cell_fn(row) for row in charges], dtype=np.int64).reshape(-1, 2)
    return cells[:, 0], cells[:, 1]


def _grid_range(low, high, params, win):
    """Return the grid points whose clamped window origin lies in low..high."""
    half = win // 2
    top = params.grid - win
    first = np.where(low <= 0, 0, low + half)
    last = np.where(high >= top, params.grid - 1, high + half)
    return first, last


def _containment(params, cell, neighbors, win, count):
    """Return per cell and grid point how many neighbor prefixes fit the window."""
    side = params.grid
    point = neighbors // params.doi_bins
    column = point % side
    row = point // side
    stride = side + 1
    corners = np.zeros(CELLS * CELLS * stride * stride)

    for k in LEVELS:
        if k > count:
            break
        low_x = np.maximum(0, column[:, :k].max(axis=1) - (win - 1))
        high_x = np.minimum(side - win, column[:, :k].min(axis=1))
        low_y = np.maximum(0, row[:, :k].max(axis=1) - (win - 1))
        high_y = np.minimum(side - win, row[:, :k].min(axis=1))
        fits = (low_x <= high_x) & (low_y <= high_y)
        x0, x1 = _grid_range(low_x[fits], high_x[fits], params, win)
        y0, y1 = _grid_range(low_y[fits], high_y[fits], params, win)
        base = cell[fits] * stride * stride

        # Add one rectangle of grid points per event
        for y, x, sign in ((y0, x0, 1), (y0, x1 + 1, -1), (y1 + 1, x0, -1), (y1 + 1, x1 + 1, 1)):
            corners += sign * np.bincount(base + y * stride + x, minlength=len(corners))

    corners = corners.reshape(CELLS * CELLS, stride, stride).cumsum(axis=1).cumsum(axis=2)
    return corners[:, :side, :side]


def _smooth_cells(score, weight):
    grid = score.reshape(CELLS, CELLS, -1)
    total = grid.copy()
    for dy, dx in ((-1, 0), (1, 0), (0, -1), (0, 1)):
        shifted = np.zeros_like(grid)
        ys = slice(max(dy, 0), CELLS + min(dy, 0))
        xs = slice(max(dx, 0), CELLS + min(dx, 0))
        yd = slice(max(-dy, 0), CELLS + min(-dy, 0))
        xd = slice(max(-dx, 0), CELLS + min(-dx, 0))
        shifted[yd, xd] = grid[ys, xs]
        total += weight * shifted
    return total.reshape(score.shape)


def build_correction(params, cell_fn, rng, n_events=16, mask=None, module=None, calibrate=None,
                     batched=False, library=None, win=7, smooth=0.25, p_compton=None):
    """Return the 4,096 correction entries (gy << 8 | gx) for a mask.

    A cell takes the grid point whose window holds the exhaustive kNN sets
    of its simulated events for the most k, rather than the point its
    events came from, because one cell gathers events whose neighbor sets
    spread over several grid points.
    """
    mask = _mask_or_none(params, mask)
    if library is None:
        library = build_library(params, mask=mask)
    corner, size = voxel_bounds(params)

    # Draw events over every voxel
    points = np.repeat(corner, n_events, axis=0) + rng.random((params.lib_depth * n_events, 3)) * size
    source = module if module is not None else light.make_module(params, rng)
    options = {} if p_compton is None else {"p_compton": p_compton}
    events = light.simulate(params, source, rng, len(points), xyz=points, **options)
    if calibrate is not None:
        charges = np.asarray(calibrate(events.charges), dtype=np.int64)
    else:
        charges = calibrated_charges(source, events.charges, mask)
    keep = charges.sum(axis=1) > 0
    charges = charges[keep]

    # Find cells and exhaustive neighbors
    cell_x, cell_y = _call_cells(cell_fn, charges, batched)
    if np.any((cell_x < 0) | (cell_x >= CELLS) | (cell_y < 0) | (cell_y >= CELLS)):
        raise ValueError("cell_fn returned a cell outside 0..63")
    cell = cell_y * CELLS + cell_x
    count = min(LEVELS[-1], params.lib_depth)
    query, _ = knn_exact.float_query(charges, mask)
    neighbors = knn_exact.knn(params, query, library, count, mask).index

    # Score grid points per cell. Each smaller window adds only a 1e-3 weight, to keep ties central.
    score = np.zeros((CELLS * CELLS, params.grid, params.grid))
    weight = 1.0
    for window in range(min(win, params.grid), 0, -2):
        score += weight * _containment(params, cell, neighbors, window, count)
        weight *= 1e-3

    # Lend sparse cells the scores of their neighbors
    score = _smooth_cells(score, smooth)

    # Take the best grid point, ties to the lower entry value
    flat = score.reshape(CELLS * CELLS, -1)
    best = flat.argmax(axis=1)
    table = ((best // params.grid) << 8 | best % params.grid).astype(np.uint16)
    filled = flat.max(axis=1) > 0

    # Fill cells no event reached from the nearest reached cell
    reached = np.flatnonzero(filled)
    empty = np.flatnonzero(~filled)
    if empty.size and reached.size:
        reached_xy = np.stack([reached % CELLS, reached // CELLS], axis=1)
        empty_xy = np.stack([empty % CELLS, empty // CELLS], axis=1)
        distance = ((empty_xy[:, None, :] - reached_xy[None, :, :]) ** 2).sum(axis=2)
        table[empty] = table[reached[np.argmin(distance, axis=1)]]
    return table
