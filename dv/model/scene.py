# ============================================================================
# scene.py : synthetic hyperspectral cubes and BIL beats
# ============================================================================

import numpy as np

SAMPLE_MAX = 0x3FFE


def covariance(det_bands, cond, sigma_max, seed):
    """random covariance with eigenvalues log-spaced over the condition number"""
    rng = np.random.default_rng(seed)
    basis, _ = np.linalg.qr(rng.standard_normal((det_bands, det_bands)))
    top = sigma_max ** 2
    eig = np.geomspace(top, top / cond, det_bands)
    cov = (basis * eig) @ basis.T
    return 0.5 * (cov + cov.T)


def target_spectrum(det_bands, kind="fire"):
    bands = np.arange(det_bands) / max(det_bands - 1, 1)
    if kind == "fire":
        return 0.2 + bands ** 2
    if kind == "plume":
        return np.exp(-((bands - 0.4) / 0.08) ** 2)
    return np.ones(det_bands)


class Scene:
    """detection-space cube on a band map, rendered to input samples"""

    def __init__(self, pixels, in_bands, bandmap, lines, cond=100.0,
                 sigma_max=400.0, level=4000, seed=1):
        self.pixels = pixels
        self.in_bands = in_bands
        self.bandmap = list(bandmap)
        self.lines = lines
        self.level = level
        self.rng = np.random.default_rng(seed)
        det_bands = len(self.bandmap)
        widths = np.array([w for _, w in self.bandmap], dtype=np.float64)
        self.mean = widths * level
        self.cov = covariance(det_bands, cond, sigma_max, seed + 1000)
        draw = self.rng.multivariate_normal(self.mean, self.cov,
                                            size=(lines, pixels), method="cholesky")
        self.x = np.clip(np.rint(draw), 0, widths * SAMPLE_MAX).astype(np.int64)
        self.fill = self.rng.integers(level // 2, level * 3 // 2,
                                      size=(lines, in_bands, pixels))
        self.overrides = []
        self.targets = []
        self.bad_columns = []
        self.materials = []

    # ------------------------------------------------------------------
    # Edits
    # ------------------------------------------------------------------
    def implant(self, line, pixel, spectrum, amplitude):
        widths = np.array([w for _, w in self.bandmap])
        value = self.x[line, pixel] + np.rint(amplitude * np.asarray(spectrum))
        self.x[line, pixel] = np.clip(value, 0, widths * SAMPLE_MAX).astype(np.int64)
        self.targets.append((line, pixel))

    def paint(self, pixels, level, cond, sigma_max, seed):
        """a second background material over a range of pixels"""
        det_bands = len(self.bandmap)
        widths = np.array([w for _, w in self.bandmap], dtype=np.float64)
        rng = np.random.default_rng(seed)
        mean = widths * level
        cov = covariance(det_bands, cond, sigma_max, seed + 1000)
        pixels = list(pixels)
        draw = rng.multivariate_normal(mean, cov, size=(self.lines, len(pixels)),
                                       method="cholesky")
        self.x[:, pixels] = np.clip(np.rint(draw), 0, widths * SAMPLE_MAX).astype(np.int64)
        self.materials.append((pixels[0], pixels[-1], mean, cov))

    def saturate(self, line, pixel, in_band, value=0x3FFF):
        self.overrides.append((line, in_band, pixel, value))

    def bad_column(self, pixel, value=None):
        hot = 3 * self.level if value is None else value
        widths = np.array([w for _, w in self.bandmap], dtype=np.int64)
        self.x[:, pixel, :] = hot * widths
        self.bad_columns.append(pixel)

    # ------------------------------------------------------------------
    # Rendering
    # ------------------------------------------------------------------
    def raw(self, line):
        """IN_BANDS x PIXELS samples of one line"""
        raw = self.fill[line].copy()
        for b, (first, width) in enumerate(self.bandmap):
            total = self.x[line, :, b]
            base = total // width
            extra = total % width
            for k in range(width):
                raw[first + k] = base + (k < extra)
        for o_line, band, pixel, value in self.overrides:
            if o_line == line:
                raw[band, pixel] = value
        return raw.astype(np.int64)

    def beats(self, line):
        return bil_beats(self.raw(line))


def bil_beats(raw):
    """band-major beats, pixel 4j+n in bits 16n+15:16n"""
    raw = np.asarray(raw, dtype=np.uint64)
    in_bands, pixels = raw.shape
    packed = raw.reshape(in_bands, pixels // 4, 4)
    shifts = np.array([0, 16, 32, 48], dtype=np.uint64)
    words = (packed << shifts).sum(axis=2, dtype=np.uint64)
    return [int(w) for w in words.reshape(-1)]


def beats_to_bytes(beats):
    return b"".join(int(b).to_bytes(8, "little") for b in beats)
