"""PET ring source model."""

from dataclasses import dataclass

import numpy as np

CYCLE_PS = 2604.0
LIGHT_MM_PER_PS = 0.299792458
KEV = 16
PHOTON_KEV = 511.0
FACE_MM = 51.2
DEPTH_MM = 15.0
ATTENUATION_MM = 11.4
DOI_BINS = 4
Q88 = 256

# Kinds of single
TRUE, SINGLE, SCATTER, SPLIT = 0, 1, 2, 3


@dataclass
class Ring:
    """A ring of detector modules around a disk of activity."""
    modules: int = 48
    radius_mm: float = 420.0
    activity_mm: float = 120.0
    tick: int = 128
    singles_per_s: float = 1.2e6
    detect: float = 0.2
    patient_scatter: float = 0.15
    split: float = 0.06
    ctr_ps: float = 210.0
    energy_fwhm: float = 0.11

    @property
    def lsb_ps(self):
        return CYCLE_PS / self.tick

    def annihilation_rate(self):
        """Return annihilations per second that give the target singles rate per module."""
        singles_per_photon = self.detect * (1.0 + self.split)
        return self.singles_per_s * self.modules / (2.0 * singles_per_photon)


@dataclass
class Singles:
    """Singles in time order: time in TDC LSB from the start, and the fields of each."""
    time: np.ndarray
    module: np.ndarray
    energy: np.ndarray
    pos_x: np.ndarray
    pos_y: np.ndarray
    doi: np.ndarray
    kind: np.ndarray
    event: np.ndarray

    def __len__(self):
        return len(self.time)

    def take(self, order):
        return Singles(*(getattr(self, name)[order] for name in
                         ("time", "module", "energy", "pos_x", "pos_y", "doi", "kind", "event")))


def hits(ring, rng, points, angles):
    """Return (module, face position in mm, path length in mm) where each line meets the ring."""
    direction = np.stack([np.cos(angles), np.sin(angles)], axis=1)
    along = np.sum(points * direction, axis=1)
    inside = ring.radius_mm ** 2 - (np.sum(points ** 2, axis=1) - along ** 2)
    path = -along + np.sqrt(inside)
    where = points + path[:, None] * direction
    angle = np.mod(np.arctan2(where[:, 1], where[:, 0]), 2 * np.pi)
    width = 2 * np.pi / ring.modules
    module = np.floor(angle / width).astype(np.int64) % ring.modules
    face = (angle - module * width) / width * FACE_MM
    return module, face, path


def photopeak(ring, rng, count):
    sigma = ring.energy_fwhm / 2.355
    return PHOTON_KEV * (1.0 + sigma * rng.standard_normal(count))


def simulate(ring, rng, duration_ps):
    """Return the singles of ``duration_ps`` of activity, sorted by time."""
    count = rng.poisson(ring.annihilation_rate() * duration_ps * 1e-12)
    start = rng.uniform(0.0, duration_ps, count)
    radius = ring.activity_mm * np.sqrt(rng.uniform(0.0, 1.0, count))
    theta = rng.uniform(0.0, 2 * np.pi, count)
    points = np.stack([radius * np.cos(theta), radius * np.sin(theta)], axis=1)
    angle = rng.uniform(0.0, np.pi, count)

    # Two photons per annihilation, back to back
    columns = {name: [] for name in ("time", "module", "energy", "face", "event", "kind",
                                     "detected")}
    detected = rng.uniform(0.0, 1.0, (2, count)) < ring.detect
    both = detected[0] & detected[1]
    for side in range(2):
        direction = angle + side * np.pi
        scattered = rng.uniform(0.0, 1.0, count) < ring.patient_scatter
        deflect = np.where(scattered, rng.normal(0.0, 0.5, count), 0.0)
        module, face, path = hits(ring, rng, points, direction + deflect)
        energy = photopeak(ring, rng, count)

        # Lower the energy of photons scattered in the patient by their angle
        cosine = np.cos(np.abs(deflect))
        lowered = PHOTON_KEV / (1.0 + (PHOTON_KEV / 511.0) * (1.0 - cosine))
        energy = np.where(scattered, lowered * energy / PHOTON_KEV, energy)
        columns["time"].append(start + path / LIGHT_MM_PER_PS)
        columns["module"].append(module)
        columns["energy"].append(energy)
        columns["face"].append(face)
        columns["event"].append(np.arange(count))
        columns["kind"].append(np.where(both, np.where(scattered, SCATTER, TRUE), SINGLE))
        columns["detected"].append(detected[side])
    table = {name: np.concatenate(values) for name, values in columns.items()}
    keep = table.pop("detected")
    table = {name: values[keep] for name, values in table.items()}

    # Photons that scatter between modules leave two singles, next to each other
    split = rng.uniform(0.0, 1.0, len(table["time"])) < ring.split
    first = rng.uniform(50.0, 340.0, int(split.sum()))
    extra = {name: values[split].copy() for name, values in table.items()}
    extra["module"] = (extra["module"] + rng.choice([-1, 1], len(first))) % ring.modules
    extra["energy"] = extra["energy"] - first
    extra["time"] = extra["time"] + rng.uniform(50.0, 250.0, len(first))
    extra["kind"] = np.full(len(first), SPLIT)
    table["energy"][split] = first
    table = {name: np.concatenate([table[name], extra[name]]) for name in table}

    # Timing resolution per single, then TDC LSB
    sigma = ring.ctr_ps / 2.355 / np.sqrt(2.0)
    time_ps = table["time"] + sigma * rng.standard_normal(len(table["time"]))
    order = np.argsort(time_ps, kind="stable")
    size = len(order)
    depth = np.minimum(rng.exponential(ATTENUATION_MM, size), DEPTH_MM - 1e-6)
    singles = Singles(
        time=np.rint(time_ps[order] / ring.lsb_ps).astype(np.int64),
        module=table["module"][order].astype(np.int64),
        energy=np.clip(np.rint(table["energy"][order] * KEV), 0, (1 << 20) - 1).astype(np.int64),
        pos_x=np.clip(np.rint(table["face"][order] * Q88), 0, 0xFFFF).astype(np.int64),
        pos_y=np.clip(np.rint(rng.uniform(0.0, FACE_MM, size) * Q88), 0, 0xFFFF).astype(np.int64),
        doi=np.floor(depth / (DEPTH_MM / DOI_BINS)).astype(np.int64),
        kind=table["kind"][order].astype(np.int64),
        event=table["event"][order].astype(np.int64))
    return singles


def deliver(singles, ring, rng, earliest_ns=500.0, latest_ns=5000.0, spacing=64):
    """Return the arrival cycle of each single, counted from the cycle where now is 0.

    Each single arrives between ``earliest_ns`` and ``latest_ns`` after its time, and every
    module delivers in time order with at least ``spacing`` cycles between singles."""
    tick = ring.tick
    low = -(-(singles.time + int(earliest_ns * 1000 / ring.lsb_ps)) // tick)
    high = (singles.time + int(latest_ns * 1000 / ring.lsb_ps)) // tick
    wanted = rng.integers(low, high + 1)
    arrival = np.empty_like(wanted)
    for module in np.unique(singles.module):
        index = np.flatnonzero(singles.module == module)
        times = wanted[index]
        low_m, high_m = low[index], high[index]

        # Push late where a neighbour is too close, then pull back what overshoots
        placed = times.copy()
        for i in range(1, len(placed)):
            placed[i] = max(placed[i], placed[i - 1] + spacing)
        for i in range(len(placed) - 1, -1, -1):
            limit = high_m[i] if i == len(placed) - 1 else min(high_m[i], placed[i + 1] - spacing)
            placed[i] = min(placed[i], limit)
        if np.any(placed < low_m) or np.any(np.diff(placed) < spacing):
            raise ValueError(f"module {module} is too busy to deliver within the window")
        arrival[index] = placed
    return arrival


def describe(singles, ring, duration_ps):
    """Return one line of rates and mix."""
    seconds = duration_ps * 1e-12
    rate = len(singles) / seconds / ring.modules
    kinds = np.bincount(singles.kind, minlength=4)
    return (f"{len(singles)} singles, {rate / 1e6:.2f} M/s per module, "
            f"{kinds[TRUE]} in true pairs, {kinds[SCATTER]} scattered pair members, "
            f"{kinds[SINGLE]} unpaired, {kinds[SPLIT]} split between modules")
