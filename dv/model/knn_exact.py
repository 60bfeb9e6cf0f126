"""Exhaustive double-precision kNN."""

from dataclasses import dataclass

import numpy as np


@dataclass
class Neighbours:
    """Nearest patterns first, ties to the lower index, with their mean position."""

    index: np.ndarray
    distance: np.ndarray
    gx: np.ndarray
    gy: np.ndarray
    doi: np.ndarray
    x_mm: np.ndarray
    y_mm: np.ndarray


def float_query(charges, mask=None):
    """Return (query, valid) with query 512 * c / E unrounded and unsaturated."""
    charges = np.atleast_2d(np.asarray(charges, dtype=np.float64)).copy()
    if mask is not None:
        charges[:, np.asarray(mask, dtype=bool)] = 0.0
    total = charges.sum(axis=1, keepdims=True)
    valid = total[:, 0] > 0
    query = np.divide(512.0 * charges, total, out=np.zeros_like(charges), where=total > 0)
    return query, valid


def _exact_rows(query, patterns):
    difference = query[:, None, :] - patterns[None, :, :]
    return np.einsum("npc,npc->np", difference, difference)


def knn(params, queries, library, k, mask=None, chunk=2048, margin=8):
    """Return the k nearest patterns of every query over the whole library."""
    queries = np.atleast_2d(np.asarray(queries, dtype=np.float64))
    patterns = np.asarray(library, dtype=np.float64).copy()
    if mask is not None:
        mask = np.asarray(mask, dtype=bool)
        queries = queries.copy()
        queries[:, mask] = 0.0
        patterns[:, mask] = 0.0
    depth = len(patterns)
    if not 1 <= k <= depth:
        raise ValueError(f"k must be 1..{depth}")
    keep = min(depth, k + margin)
    pattern_norm = np.einsum("pc,pc->p", patterns, patterns)
    index = np.empty((len(queries), k), dtype=np.int64)
    distance = np.empty((len(queries), k))

    for start in range(0, len(queries), chunk):
        query = queries[start:start + chunk]
        query_norm = np.einsum("nc,nc->n", query, query)

        # Shortlist by the expanded form
        approx = query_norm[:, None] + pattern_norm[None, :] - 2.0 * (query @ patterns.T)
        if keep < depth:
            shortlist = np.argpartition(approx, keep - 1, axis=1)[:, :keep]
        else:
            shortlist = np.broadcast_to(np.arange(depth), approx.shape).copy()

        # Rank the shortlist exactly
        difference = query[:, None, :] - patterns[shortlist]
        exact = np.einsum("npc,npc->np", difference, difference)
        order = np.lexsort((shortlist, exact), axis=-1)
        best = np.take_along_axis(shortlist, order[:, :k], axis=1)
        best_distance = np.take_along_axis(exact, order[:, :k], axis=1)

        # Redo rows whose shortlist edge is too close to the kth distance
        if keep < depth:
            edge = np.take_along_axis(approx, shortlist, axis=1).max(axis=1)
            tolerance = 1e-9 * (query_norm + pattern_norm.max()) + 1e-9
            for row in np.flatnonzero(edge - tolerance <= best_distance[:, -1]):
                full = _exact_rows(query[row:row + 1], patterns)[0]
                order_row = np.lexsort((np.arange(depth), full))[:k]
                best[row] = order_row
                best_distance[row] = full[order_row]

        index[start:start + chunk] = best
        distance[start:start + chunk] = best_distance

    doi = index % params.doi_bins
    point = index // params.doi_bins
    gx = (point % params.grid).mean(axis=1)
    gy = (point // params.grid).mean(axis=1)
    return Neighbours(index, distance, gx, gy, doi.mean(axis=1),
                      (gx + 0.5) * params.grid_pitch, (gy + 0.5) * params.grid_pitch)
