"""LYSO block light model."""

from dataclasses import dataclass, field

import numpy as np

STAMP_BITS = 20
STAMP_MOD = 1 << STAMP_BITS
CHARGE_MAX = 4095
C_MM_PER_PS = 0.299792458


@dataclass(frozen=True)
class Params:
    """Block geometry in mm and ps."""

    ch_side: int = 8
    grid: int = 32
    doi_bins: int = 4
    grid_pitch: float = 1.6
    thickness: float = 15.0
    fill: float = 0.94
    top_reflectivity: float = 0.4
    mean_free_path: float = 11.4
    photons_per_kev: float = 13.0
    refractive_index: float = 1.82
    stamp_lsb_ps: float = 10.0
    hit_threshold: int = 3

    @property
    def n_ch(self):
        return self.ch_side * self.ch_side

    @property
    def side(self):
        return self.grid * self.grid_pitch

    @property
    def sipm_pitch(self):
        return self.side / self.ch_side

    @property
    def beats(self):
        return -(-self.n_ch // 4)

    @property
    def lib_depth(self):
        return self.grid * self.grid * self.doi_bins

    @property
    def doi_thickness(self):
        return self.thickness / self.doi_bins

    def sipm_centres(self):
        """Return the (N_CH, 2) SiPM centres, channel row*CH_SIDE + col."""
        index = np.arange(self.n_ch)
        col = index % self.ch_side
        row = index // self.ch_side
        return np.stack([(col + 0.5) * self.sipm_pitch,
                         (row + 0.5) * self.sipm_pitch], axis=1)


@dataclass
class Module:
    """Channel truth of one module (gain in LSB per photon, skew in TDC LSB)."""

    params: Params
    gain: np.ndarray
    pedestal: np.ndarray
    skew: np.ndarray
    gain_nominal: float = 1.6
    noise_sigma: float = 2.0
    jitter_sigma: float = 8.0

    def gain_table(self):
        """Return unsigned Q1.15 gain correction per channel (uint16)."""
        table = np.floor(32768.0 * self.gain_nominal / self.gain + 0.5)
        return np.clip(table, 0, 65535).astype(np.uint16)

    def pedestal_table(self):
        """Return the pedestal per channel (uint16, 12 bits used)."""
        return self.pedestal.astype(np.uint16)

    def skew_table(self):
        """Return the skew correction per channel, minus the truth (int16)."""
        return (-self.skew).astype(np.int16)

    def channel_words(self, mask=None):
        """Return the 64-bit channel table words as Python ints."""
        if mask is None:
            mask = np.zeros(self.params.n_ch, dtype=bool)
        words = []
        for pedestal, gain, masked, skew in zip(self.pedestal_table(), self.gain_table(),
                                                mask, self.skew_table()):
            words.append((int(pedestal) & 0xFFF) | (int(gain) << 16) | (int(bool(masked)) << 32)
                         | ((int(skew) & 0xFFFF) << 48))
        return words


def make_module(params, rng, gain_nominal=1.6, gain_spread=0.05, pedestal_range=(60, 140),
                skew_range=300, noise_sigma=2.0, jitter_sigma=8.0):
    """Draw the channel truth of a module."""
    n_ch = params.n_ch
    gain = gain_nominal * (1.0 + rng.uniform(-gain_spread, gain_spread, n_ch))
    pedestal = rng.integers(pedestal_range[0], pedestal_range[1] + 1, n_ch)
    skew = rng.integers(-skew_range, skew_range + 1, n_ch)
    return Module(params, gain, pedestal, skew, gain_nominal, noise_sigma, jitter_sigma)


def _rectangle_solid_angle(dx1, dx2, dy1, dy2, height):
    def corner(x, y):
        return np.arctan(x * y / (height * np.sqrt(x * x + y * y + height * height)))

    return corner(dx2, dy2) - corner(dx1, dy2) - corner(dx2, dy1) + corner(dx1, dy1)


def light_fraction(params, points):
    """Return the (M, N_CH) detected fraction of light emitted at (M, 3) points."""
    points = np.atleast_2d(np.asarray(points, dtype=np.float64))
    centres = params.sipm_centres()
    half = 0.5 * params.fill * params.sipm_pitch
    x = points[:, 0:1]
    y = points[:, 1:2]

    # Keep the point off the sensor plane where the formula is singular
    z = np.clip(points[:, 2:3], 1e-4, params.thickness)

    dx1 = centres[:, 0] - half - x
    dx2 = centres[:, 0] + half - x
    dy1 = centres[:, 1] - half - y
    dy2 = centres[:, 1] + half - y

    # Add direct and mirrored light
    direct = _rectangle_solid_angle(dx1, dx2, dy1, dy2, z)
    mirror = _rectangle_solid_angle(dx1, dx2, dy1, dy2, 2.0 * params.thickness - z)
    return (direct + params.top_reflectivity * mirror) / (4.0 * np.pi)


def draw_depth(params, rng, n, mode="exp"):
    """Draw interaction depths in mm above the sensor face."""
    if mode == "uniform":
        return rng.uniform(0.0, params.thickness, n)
    if mode != "exp":
        raise ValueError(f"unknown depth mode {mode!r}")
    keep = 1.0 - np.exp(-params.thickness / params.mean_free_path)
    travel = -params.mean_free_path * np.log1p(-rng.uniform(0.0, keep, n))
    return params.thickness - travel


def _inside(params, points):
    return np.all((points >= 0.0) & (points <= [params.side, params.side, params.thickness]), axis=1)


def draw_second_site(params, rng, first, mean_distance=10.0):
    """Place a Compton second site around each first site, inside the crystal."""
    second = np.empty_like(first)
    todo = np.arange(len(first))
    while todo.size:
        direction = rng.normal(size=(todo.size, 3))
        direction /= np.linalg.norm(direction, axis=1, keepdims=True)
        distance = rng.exponential(mean_distance, todo.size)
        trial = first[todo] + direction * distance[:, None]
        ok = _inside(params, trial)
        second[todo[ok]] = trial[ok]
        todo = todo[~ok]
    return second


@dataclass
class Events:
    """Simulated events with their truth."""

    params: Params
    site1: np.ndarray
    site2: np.ndarray
    energy1: np.ndarray
    energy2: np.ndarray
    compton: np.ndarray
    scattered: np.ndarray
    t_true: np.ndarray
    photons: np.ndarray
    charges: np.ndarray
    stamps: np.ndarray
    hits: np.ndarray
    extra: dict = field(default_factory=dict)

    def __len__(self):
        return len(self.t_true)

    @property
    def energy(self):
        return self.energy1 + self.energy2

    @property
    def centroid(self):
        """Return the energy-weighted mean of the two sites."""
        weight = (self.energy2 / self.energy)[:, None]
        return self.site1 + weight * (self.site2 - self.site1)


def expected_photons(params, points, energy):
    """Return the mean detected photons per channel for sites of the given energy in keV."""
    return params.photons_per_kev * np.asarray(energy, dtype=np.float64)[:, None] * \
        light_fraction(params, points)


def simulate(params, module, rng, n, *, depth="exp", xyz=None, xy_box=None, p_compton=0.3,
             scatter_fraction=0.0, t_true=None, chunk=8192):
    """Simulate n events on a module."""
    n_ch = params.n_ch

    # Draw first sites
    if xyz is not None:
        site1 = np.broadcast_to(np.asarray(xyz, dtype=np.float64), (n, 3)).copy()
    else:
        x0, x1, y0, y1 = xy_box if xy_box is not None else (0.0, params.side, 0.0, params.side)
        site1 = np.stack([rng.uniform(x0, x1, n), rng.uniform(y0, y1, n),
                          draw_depth(params, rng, n, depth)], axis=1)

    # Draw energies and Compton splits
    scattered = rng.random(n) < scatter_fraction
    energy = np.where(scattered, rng.uniform(150.0, 511.0, n), 511.0)
    compton = rng.random(n) < p_compton
    split_high = np.minimum(340.0, energy - 50.0)
    energy1 = np.where(compton, 50.0 + rng.random(n) * (split_high - 50.0), energy)
    energy2 = energy - energy1
    site2 = site1.copy()
    if compton.any():
        site2[compton] = draw_second_site(params, rng, site1[compton])

    # Count photons per site
    photons = np.empty((n, n_ch), dtype=np.int64)
    first_arrival = np.empty((n, n_ch))
    centres = np.concatenate([params.sipm_centres(), np.zeros((n_ch, 1))], axis=1)
    speed = C_MM_PER_PS / params.refractive_index
    for start in range(0, n, chunk):
        part = slice(start, min(n, start + chunk))
        mean1 = expected_photons(params, site1[part], energy1[part])
        mean2 = expected_photons(params, site2[part], energy2[part])
        count1 = rng.poisson(mean1)
        count2 = rng.poisson(mean2)
        photons[part] = count1 + count2

        # Take the transit of the earliest site that gives light
        transit1 = np.linalg.norm(site1[part, None, :] - centres[None], axis=2) / speed
        gamma = np.linalg.norm(site2[part] - site1[part], axis=1)[:, None] / C_MM_PER_PS
        transit2 = gamma + np.linalg.norm(site2[part, None, :] - centres[None], axis=2) / speed
        transit = np.where(count1 > 0, transit1, transit2)
        first_arrival[part] = np.where((count1 > 0) & (count2 > 0),
                                       np.minimum(transit1, transit2), transit)

    # Convert to charge
    noise = rng.normal(0.0, module.noise_sigma, (n, n_ch))
    charges = np.floor(module.gain * photons + module.pedestal + noise + 0.5)
    charges = np.clip(charges, 0, CHARGE_MAX).astype(np.int64)

    # Stamp hit channels
    if t_true is None:
        t_true = rng.integers(0, STAMP_MOD, n)
    t_true = np.broadcast_to(np.asarray(t_true, dtype=np.int64), (n,)).copy()
    sigma = module.jitter_sigma * np.sqrt(1.0 + 30.0 / np.maximum(photons, 1))
    arrival = t_true[:, None] + first_arrival / params.stamp_lsb_ps + module.skew \
        + rng.normal(0.0, 1.0, (n, n_ch)) * sigma
    hits = photons >= params.hit_threshold
    stamps = np.mod(np.floor(arrival + 0.5).astype(np.int64), STAMP_MOD)
    stamps = np.where(hits, stamps, rng.integers(0, STAMP_MOD, (n, n_ch)))

    return Events(params, site1, site2, energy1, energy2, compton, scattered, t_true,
                  photons, charges, stamps, hits)


def anger_centroid(params, values):
    """Return the light-weighted x, y centroid in mm."""
    values = np.atleast_2d(np.asarray(values, dtype=np.float64))
    centres = params.sipm_centres()
    total = values.sum(axis=1, keepdims=True)
    return (values @ centres) / np.where(total > 0, total, 1.0)
