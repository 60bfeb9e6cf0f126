"""Floating-point LOR bins."""

import math
import sys

import numpy as np

from thy_hist_model import GAIN, decode_records, signed


def float_bins(geometry, words):
    """Return the angle, radial, plane and TOF bins and both rings of every record in double
    precision, from the same register values, with atan2 and exact trigonometry."""
    fields = decode_records(words)
    value = geometry.value
    rows, _ = geometry.table()

    def point(module, pos_x, pos_y, doi):
        entry = rows[module].astype(float)
        depth = value["DOI_SCALE"] * doi + value["DOI_OFFSET"]
        x = pos_x * 4.0
        px = entry[:, 0] + (x * entry[:, 2] + depth * entry[:, 4]) / 16384.0
        py = entry[:, 1] + (x * entry[:, 3] + depth * entry[:, 5]) / 16384.0
        pz = np.where(entry[:, 7] == 1, entry[:, 6] - pos_y * 4.0, entry[:, 6] + pos_y * 4.0)
        return px, py, pz

    x1, y1, z1 = point(fields["module_a"], fields["x_a"], fields["y_a"], fields["doi_a"])
    x2, y2, z2 = point(fields["module_b"], fields["x_b"], fields["y_b"], fields["doi_b"])
    dt = fields["dt"].astype(float)

    # Fold into [0, pi)
    phi = np.arctan2(y2 - y1, x2 - x1)
    fold = phi < 0
    fold |= np.isclose(phi, math.pi, rtol=0, atol=1e-15) | (phi >= math.pi)
    x1, x2 = np.where(fold, x2, x1), np.where(fold, x1, x2)
    y1, y2 = np.where(fold, y2, y1), np.where(fold, y1, y2)
    z1, z2 = np.where(fold, z2, z1), np.where(fold, z1, z2)
    dt = np.where(fold, -dt, dt)
    phi = np.arctan2(y2 - y1, x2 - x1)
    phi = np.where(phi >= math.pi, 0.0, phi)

    # Bins with the gain that the scales absorb
    cos, sin = np.cos(phi), np.sin(phi)
    scale = 64 * GAIN
    s = (y1 * cos - x1 * sin) * scale
    t1 = (x1 * cos + y1 * sin) * scale
    length = np.hypot(x2 - x1, y2 - y1) * scale
    angles = value["ANGLES"]
    angle = np.clip(np.floor(phi / math.pi * angles), 0, angles - 1).astype(np.int64)
    radial = np.floor(s * value["RADIAL_SCALE"] / 2 ** 40).astype(np.int64) + value["RADIAL_CENTER"]
    ring1 = np.floor((z1 - value["Z_MIN"]) * value["RING_SCALE"] / 2 ** 30).astype(np.int64)
    ring2 = np.floor((z2 - value["Z_MIN"]) * value["RING_SCALE"] / 2 ** 30).astype(np.int64)
    index = np.clip(ring2 - ring1 + geometry.build.rings_max - 1, 0,
                    geometry.build.plane_entries - 1)
    plane = geometry.plane_offset[index] + ring1 + ring2
    middle = t1 + length / 2 - dt * value["TOF_DT_SCALE"] / 16
    tof = np.floor(middle * value["TOF_SCALE"] / 2 ** 40).astype(np.int64) + value["TOF_CENTER"]
    return {"angle": angle, "radial": radial, "plane": plane, "tof": tof, "ring1": ring1,
            "ring2": ring2}


def compare(geometry, words):
    """Compare the bit-exact bins with the float ones on records that bin in both."""
    exact = geometry.bins(words)
    ideal = float_bins(geometry, words)
    used = exact["cause"] == 0
    names = ("angle", "radial", "plane", "tof")
    same = np.ones(int(used.sum()), dtype=bool)
    worst = {}
    for name in names:
        difference = np.abs(exact[name][used] - ideal[name][used])
        same &= difference == 0
        worst[name] = int(difference.max()) if difference.size else 0
    return int(used.sum()), int(same.sum()), worst


def main():
    import scanner as scanners
    import source as sources
    from thy_hist_model import Build

    count = int(sys.argv[1]) if len(sys.argv) > 1 else 100000
    build = Build.named("default")
    layout = scanners.Layout()
    values, table, planes, _ = scanners.registers(layout, build.rings_max)
    geometry = configured_geometry(values, table, planes, build)
    words = sources.Source(layout.scanner, np.random.default_rng(11)).records(count)
    binned, same, worst = compare(geometry, words)
    print(f"geometry: {binned} of {count} records binned, {same} identical "
          f"({100 * same / max(binned, 1):.3f} %), largest differences {worst}")


def configured_geometry(values, table, planes, build):
    """Return a Geometry from register values and table writes."""
    from thy_hist_model import CONFIG, Geometry

    regs = {name: 0 for name in CONFIG}
    regs.update(values)
    modules = [None] * 64
    for module, entry in table:
        modules[module] = (signed(entry["MODULE_ORIGIN_X"], 20), signed(entry["MODULE_ORIGIN_Y"], 20),
                           signed(entry["MODULE_AXIS"], 16), signed(entry["MODULE_AXIS"] >> 16, 16),
                           signed(entry["MODULE_DEPTH"], 16),
                           signed(entry["MODULE_DEPTH"] >> 16, 16),
                           signed(entry["MODULE_AXIAL"], 20), entry["MODULE_AXIAL"] >> 31 & 1)
    plane_table = [None] * build.plane_entries
    for entry, data in planes:
        plane_table[entry] = (signed(data, 16), bool(data >> 31 & 1))
    return Geometry(regs, modules, plane_table, build)


if __name__ == "__main__":
    main()
