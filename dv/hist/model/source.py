"""Histogrammer source model."""

import math

import numpy as np

from scanner import LIGHT, TDC_LSB, Scanner
from thy_hist_model import record_word

MU_LYSO = 0.087          # per mm at 511 keV
CTR_PS = 210.0           # coincidence time resolution, FWHM
POSITION_MM = 0.5        # sigma of the engine's position estimate
PHOTOPEAK = 8176
WINDOW_LSB = 200         # half-width of the delayed window, TDC LSB


class Source:
    """Annihilations in a scanner and the records they make."""

    def __init__(self, scanner=None, rng=None):
        self.scanner = scanner or Scanner()
        self.rng = rng or np.random.default_rng(1)
        self.time = 1000

    # Activity
    def points(self, count, centres=((0.0, 0.0, 0.0),)):
        """Draw annihilations from point sources, equally shared."""
        centres = np.array(centres, dtype=float)
        pick = self.rng.integers(0, len(centres), count)
        return centres[pick] + self.rng.normal(0, 0.3, (count, 3))

    def cylinder(self, count, radius=100.0, length=None):
        length = self.scanner.length if length is None else length
        r = radius * np.sqrt(self.rng.uniform(0, 1, count))
        a = self.rng.uniform(0, 2 * math.pi, count)
        z = self.rng.uniform(-length / 2, length / 2, count)
        return np.stack([r * np.cos(a), r * np.sin(a), z], axis=1)

    # Detection
    def hits(self, starts, directions):
        """Return per photon (detected, module, pos_x, pos_y, doi, path) as arrays."""
        scanner = self.scanner
        count = len(starts)
        slots = np.arange(scanner.per_ring)
        theta = 2 * np.pi * slots / scanner.per_ring
        normals = np.stack([np.cos(theta), np.sin(theta)], axis=1)
        along = directions[:, :2] @ normals.T
        reach = (scanner.radius - starts[:, :2] @ normals.T) / np.where(along > 1e-9, along, 1)
        reach = np.where((along > 1e-9) & (reach > 0), reach, np.inf)
        slot = np.argmin(reach, axis=1)
        distance = reach[np.arange(count), slot]
        cosine = along[np.arange(count), slot]
        detected = np.isfinite(distance)

        # Depth of interaction from attenuation in the crystal
        travel = self.rng.exponential(1 / MU_LYSO, count)
        depth = travel * cosine
        detected &= depth < scanner.depth
        path = np.where(detected, distance + travel, 0)
        point = starts + directions * path[:, None]
        ring = np.floor((point[:, 2] + scanner.length / 2) / scanner.face).astype(np.int64)
        detected &= (ring >= 0) & (ring < scanner.rings)
        ring = np.clip(ring, 0, scanner.rings - 1)
        module = ring * scanner.per_ring + slot
        frames = [scanner.frame(m) for m in range(scanner.modules)]
        corner = np.array([f[0] for f in frames])[module]
        axis = np.array([f[1] for f in frames])[module]
        axial = np.array([f[3] for f in frames])[module]
        local_x = ((point[:, 0] - corner[:, 0]) * axis[:, 0]
                   + (point[:, 1] - corner[:, 1]) * axis[:, 1])
        local_y = point[:, 2] - axial
        local_x += self.rng.normal(0, POSITION_MM, count)
        local_y += self.rng.normal(0, POSITION_MM, count)
        detected &= (local_x >= 0) & (local_x < scanner.face)
        detected &= (local_y >= 0) & (local_y < scanner.face)
        from_sensor = scanner.depth - depth
        doi = np.clip((from_sensor / (scanner.depth / scanner.doi_bins)).astype(np.int64), 0,
                      scanner.doi_bins - 1)
        pos_x = np.clip((local_x * 256).astype(np.int64), 0, 13107)
        pos_y = np.clip((local_y * 256).astype(np.int64), 0, 13107)
        return detected, module, pos_x, pos_y, doi * 16, path

    def directions(self, count):
        cos_polar = self.rng.uniform(-1, 1, count)
        azimuth = self.rng.uniform(0, 2 * np.pi, count)
        sin_polar = np.sqrt(1 - cos_polar ** 2)
        return np.stack([sin_polar * np.cos(azimuth), sin_polar * np.sin(azimuth), cos_polar],
                        axis=1)

    def pack(self, first, second, kind, dt):
        """Pack one record with module A the lower number."""
        if first[0] > second[0]:
            first, second = second, first
            dt = -dt
        self.time += int(self.rng.integers(20, 2000))
        energy = int(self.rng.normal(PHOTOPEAK, 380))
        sides = [(int(hit[1]), int(hit[2]), int(hit[3]), energy) for hit in (first, second)]
        return record_word(self.time, int(first[0]), int(second[0]), int(dt), kind, sides[0],
                           sides[1])

    def records(self, count, origins=None, delayed=0.0, cylinder_radius=100.0):
        """Return ``count`` records, a fraction ``delayed`` of them randoms."""
        words = []
        sigma = CTR_PS / 2.355 / 1000
        wanted = {1: round(count * delayed)}
        wanted[0] = count - wanted[1]
        made = {0: 0, 1: 0}
        while len(words) < count:
            batch = 4 * (count - len(words)) + 64
            if origins is None:
                starts = self.cylinder(batch, cylinder_radius)
            else:
                origins = np.asarray(origins, dtype=float)
                starts = origins[self.rng.integers(0, len(origins), batch)]
            directions = self.directions(batch)
            side_a = self.hits(starts, directions)
            side_b = self.hits(starts, -directions)
            paired = side_a[0] & side_b[0] & (side_a[1] != side_b[1])
            flight = (side_b[5] - side_a[5]) / LIGHT
            dt = np.rint((flight + self.rng.normal(0, sigma, batch)) / TDC_LSB).astype(np.int64)
            randoms = self.rng.uniform(0, 1, batch) < delayed
            singles = [i for i in np.flatnonzero(side_a[0] & randoms)]
            for index in range(batch):
                if len(words) >= count:
                    break
                first = tuple(array[index] for array in side_a)[1:]
                second = tuple(array[index] for array in side_b)[1:]
                if randoms[index] and made[1] < wanted[1]:
                    # A random pairs side A with the photon of another annihilation
                    if not side_a[0][index] or not singles:
                        continue
                    other = singles[int(self.rng.integers(0, len(singles)))]
                    second = tuple(array[other] for array in side_a)[1:]
                    if second[0] == first[0]:
                        continue
                    window = int(self.rng.integers(-WINDOW_LSB, WINDOW_LSB + 1))
                    words.append(self.pack(first, second, 1, window))
                    made[1] += 1
                elif paired[index] and made[0] < wanted[0]:
                    words.append(self.pack(first, second, 0, dt[index]))
                    made[0] += 1
        return words


def main():
    source = Source(Scanner(), np.random.default_rng(3))
    words = source.records(2000, delayed=0.1)
    kinds = sum((word >> 64) & 1 for word in words)
    print(f"source: {len(words)} records, {kinds} delayed")
    for word in words[:4]:
        print(f"  {word:064x}")


if __name__ == "__main__":
    main()
