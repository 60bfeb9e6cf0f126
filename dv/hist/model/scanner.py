"""Scanner tables and scales."""

import math

from thy_hist_model import GAIN, PAGE

LIGHT = 299.792458          # mm per ns
TDC_LSB = 2.604 / 128       # ns, the coincidence processor's time LSB at TICK 128
UNIT = 1024                 # scanner lengths in 1/1024 mm


class Scanner:
    """Rings of flat LYSO modules around the axis."""

    def __init__(self, rings=2, per_ring=24, radius=194.4, depth=15.0, face=51.2,
                 doi_bins=4):
        self.rings = rings
        self.per_ring = per_ring
        self.radius = radius
        self.depth = depth
        self.face = face
        self.doi_bins = doi_bins
        self.length = rings * face

    @property
    def modules(self):
        return self.rings * self.per_ring

    def angle(self, module):
        return 2 * math.pi * (module % self.per_ring) / self.per_ring

    def frame(self, module):
        """Return the float frame of a module: sensor-face corner, x axis, depth axis and the
        axial position of local y = 0, all in mm."""
        theta = self.angle(module)
        normal = (math.cos(theta), math.sin(theta))
        axis = (-normal[1], normal[0])
        outer = self.radius + self.depth
        corner = (outer * normal[0] - self.face / 2 * axis[0],
                  outer * normal[1] - self.face / 2 * axis[1])
        inward = (-normal[0], -normal[1])
        axial = (module // self.per_ring) * self.face - self.length / 2
        return corner, axis, inward, axial

    def module_registers(self, module):
        """Return the values of MODULE_ORIGIN_X, _ORIGIN_Y, _AXIS, _DEPTH and _AXIAL."""
        corner, axis, inward, axial = self.frame(module)

        def q14(value):
            return round(value * (1 << 14)) & 0xFFFF

        def length(value):
            return round(value * UNIT) & 0xFFFFF

        return {"MODULE_ORIGIN_X": length(corner[0]), "MODULE_ORIGIN_Y": length(corner[1]),
                "MODULE_AXIS": q14(axis[0]) | q14(axis[1]) << 16,
                "MODULE_DEPTH": q14(inward[0]) | q14(inward[1]) << 16,
                "MODULE_AXIAL": length(axial)}

    def doi_registers(self):
        """Return DOI_SCALE and DOI_OFFSET for DOI in Q2.4 bins from the sensor face."""
        bin_mm = self.depth / self.doi_bins
        scale = round(bin_mm * UNIT / 16)
        offset = round(bin_mm / 2 * UNIT)
        return {"DOI_SCALE": scale & 0xFFF, "DOI_OFFSET": offset & 0x3FFFF}


class Layout:
    """Sinogram dimensions and the memory layout of one bank."""

    def __init__(self, angles=384, radial=192, radial_mm=2.0, ring_mm=3.2, rings=None,
                 span=3, max_difference=None, tof_bins=17, tof_mm=None, kinds=2,
                 bin_bytes=2, z_min=None, scanner=None):
        self.scanner = scanner or Scanner()
        self.angles = angles
        self.radial = radial
        self.radial_mm = radial_mm
        self.ring_mm = ring_mm
        self.rings = rings if rings is not None else round(self.scanner.length / ring_mm)
        self.span = span
        self.max_difference = self.rings - 1 if max_difference is None else max_difference
        self.tof_bins = tof_bins
        self.tof_mm = tof_mm if tof_mm is not None else 8 * TDC_LSB * LIGHT / 2
        self.kinds = kinds
        self.bin_bytes = bin_bytes
        self.z_min = -self.scanner.length / 2 if z_min is None else z_min
        self.offsets, self.planes = self.plane_table()

    def segments(self):
        """Return the ring-difference ranges of the segments in plane order."""
        half = (self.span - 1) // 2
        ranges = [(-half, half)]
        step = 1
        while step * self.span - half <= self.max_difference:
            low = step * self.span - half
            high = min(step * self.span + half, self.max_difference)
            ranges += [(low, high), (-high, -low)]
            step += 1
        return ranges

    def plane_table(self):
        """Return {ring difference: PLANE_OFFSET} and the number of planes."""
        offsets = {}
        start = 0
        for low, high in self.segments():
            nearest = min(abs(low), abs(high)) if low * high > 0 else 0
            for difference in range(low, high + 1):
                if abs(difference) <= self.max_difference and abs(difference) < self.rings:
                    offsets[difference] = start - nearest
            start += 2 * self.rings - 1 - 2 * nearest
        return offsets, start

    def scales(self):
        """Return the scale and centre registers."""
        radial_scale = round((1 << 24) / (GAIN * self.radial_mm))
        tof_scale = round((1 << 24) / (GAIN * self.tof_mm))
        shift_mm = TDC_LSB * LIGHT / 2
        tof_dt_scale = round(16 * shift_mm * (1 << 16) * GAIN)
        ring_scale = round((1 << 20) / self.ring_mm)
        values = {"ANGLES": self.angles, "RADIAL": self.radial, "RADIAL_SCALE": radial_scale,
                  "RADIAL_CENTER": self.radial // 2, "RINGS": self.rings,
                  "Z_MIN": round(self.z_min * UNIT) & 0x3FFFFF, "RING_SCALE": ring_scale,
                  "TOF_BINS": self.tof_bins, "TOF_SCALE": tof_scale,
                  "TOF_CENTER": self.tof_bins // 2, "TOF_DT_SCALE": tof_dt_scale}
        for name in ("RADIAL_SCALE", "TOF_SCALE", "TOF_DT_SCALE", "RING_SCALE"):
            if not 0 <= values[name] < 1 << 24:
                raise ValueError(f"{name} {values[name]} does not fit 24 bits")
        return values

    def strides(self):
        """Return the dense strides and the bank size rounded up to 4 KB."""
        angle = self.radial * self.bin_bytes
        plane = self.angles * angle
        tof = self.planes * plane
        kind = self.tof_bins * tof
        size = -(-self.kinds * kind // PAGE) * PAGE
        return {"ANGLE_STRIDE": angle, "PLANE_STRIDE": plane, "TOF_STRIDE": tof,
                "KIND_STRIDE": kind if self.kinds > 1 else 0}, size

    def plane_entries(self, rings_max):
        """Return (entry, PLANE_DATA) for every valid entry of the plane table."""
        entries = []
        for difference, offset in sorted(self.offsets.items()):
            entries.append((difference + rings_max - 1, (offset & 0xFFFF) | 1 << 31))
        return entries


def registers(layout, rings_max, bases=(0x10_0000_0000, 0x20_0000_0000), modules=None):
    """Return (register writes in order, module table writes, plane table writes, size)."""
    scanner = layout.scanner
    modules = range(scanner.modules) if modules is None else modules
    values = dict(scanner.doi_registers())
    values.update(layout.scales())
    strides, size = layout.strides()
    values.update(strides)
    enable = sum(1 << m for m in modules)
    values["MODULE_ENABLE_LO"] = enable & 0xFFFFFFFF
    values["MODULE_ENABLE_HI"] = enable >> 32
    values["BANK0_BASE_LO"] = bases[0] & 0xFFFFFFFF
    values["BANK0_BASE_HI"] = bases[0] >> 32
    values["BANK1_BASE_LO"] = bases[1] & 0xFFFFFFFF
    values["BANK1_BASE_HI"] = bases[1] >> 32
    values["BANK_SIZE_LO"] = size & 0xFFFFFFFF
    values["BANK_SIZE_HI"] = size >> 32
    table = [(m, scanner.module_registers(m)) for m in modules]
    return values, table, layout.plane_entries(rings_max), size


def main():
    scanner = Scanner()
    layout = Layout(scanner=scanner)
    print(f"scanner: {scanner.rings} rings of {scanner.per_ring} modules, inscribed radius "
          f"{scanner.radius} mm, {scanner.depth} mm crystals in {scanner.doi_bins} DOI bins")
    for name, value in scanner.doi_registers().items():
        print(f"  {name} = {value}")
    for module in (0, 6, 24):
        print(f"  module {module}: " + ", ".join(f"{k} 0x{v:08x}" for k, v in
                                                 scanner.module_registers(module).items()))
    print(f"layout: {layout.angles} angles, {layout.radial} radial bins of {layout.radial_mm} mm, "
          f"{layout.rings} rings of {layout.ring_mm} mm, span {layout.span}, "
          f"{layout.planes} planes, {layout.tof_bins} TOF bins of {layout.tof_mm:.2f} mm")
    for name, value in layout.scales().items():
        print(f"  {name} = {value}")
    strides, size = layout.strides()
    for name, value in strides.items():
        print(f"  {name} = {value}")
    print(f"  BANK_SIZE = {size} ({size / 2**20:.1f} MiB)")
    print(f"  plane table: {len(layout.offsets)} entries")


if __name__ == "__main__":
    main()
