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
        self.abundances = []
        self.signatures = None

    # ------------------------------------------------------------------
    # Edits
    # ------------------------------------------------------------------
    def implant(self, line, pixel, spectrum, amplitude):
        widths = np.array([w for _, w in self.bandmap])
        value = self.x[line, pixel] + np.rint(amplitude * np.asarray(spectrum))
        self.x[line, pixel] = np.clip(value, 0, widths * SAMPLE_MAX).astype(np.int64)
        self.targets.append((line, pixel))

    def mix(self, line, pixel, signature, abundance, target=0):
        """linear mixture of a signature into a pixel at a known abundance"""
        widths = np.array([w for _, w in self.bandmap])
        value = np.rint((1.0 - abundance) * self.x[line, pixel]
                        + abundance * np.asarray(signature, dtype=np.float64))
        self.x[line, pixel] = np.clip(value, 0, widths * SAMPLE_MAX).astype(np.int64)
        self.abundances.append((line, pixel, target, abundance))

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


# ============================================================================
# Matched-filter scenes
# ============================================================================
def signatures(bandmap, level, count, contrast=0.6, seed=3):
    """count x D target spectra around the background level, in detection units"""
    det_bands = len(bandmap)
    widths = np.array([w for _, w in bandmap], dtype=np.float64)
    bands = np.arange(det_bands) / max(det_bands - 1, 1)
    rng = np.random.default_rng(seed)
    shapes = []
    for k in range(count):
        if k == 0:
            shape = target_spectrum(det_bands, "fire") - 0.6
        elif k == 1:
            shape = target_spectrum(det_bands, "plume")
        else:
            centre = rng.uniform(0.1, 0.9)
            width = rng.uniform(0.05, 0.2)
            shape = rng.choice((-1.0, 1.0)) * np.exp(-((bands - centre) / width) ** 2)
            shape += 0.2 * np.sin(2 * np.pi * rng.uniform(1, 4) * bands + rng.uniform(0, 6))
        shapes.append(shape / np.abs(shape).max())
    sig = widths * level * (1.0 + contrast * np.array(shapes))
    return np.clip(sig, 0, widths * SAMPLE_MAX)


def mf_scene(pixels, in_bands, bandmap, lines, targets=2, cond=100.0,
             abundances=(0.05, 0.1, 0.2, 0.5, 1.0), train_lines=1,
             sigma_max=400.0, level=4000, contrast=0.6, seed=1):
    """background of a chosen condition number with signatures at known abundances

    Lines from train_lines on get every abundance of every target once, at
    distinct random pixels; scene.abundances lists (line, pixel, target,
    abundance).
    """
    scene = Scene(pixels, in_bands, bandmap, lines, cond=cond,
                  sigma_max=sigma_max, level=level, seed=seed)
    scene.signatures = signatures(bandmap, level, targets, contrast, seed + 7)
    rng = np.random.default_rng(seed + 11)
    for line in range(train_lines, lines):
        count = targets * len(abundances)
        spots = rng.choice(pixels, size=min(count, pixels), replace=False)
        for n, pixel in enumerate(spots):
            k, a = divmod(n, len(abundances))
            scene.mix(line, int(pixel), scene.signatures[k], abundances[a], k)
    return scene


def weak_plume_scene(pixels, in_bands, bandmap, lines, excl_threshold, threshold,
                     cond=100.0, targets=1, plume=None, train_lines=1,
                     sigma_max=400.0, level=4000, contrast=0.6, seed=1):
    """a plume of target 0 whose abundances lie between the two thresholds

    The plume covers the pixel range `plume` (the middle quarter by default)
    of every line from train_lines on, so its pixels are left out of the
    statistics without being reported.
    """
    assert excl_threshold < threshold
    scene = Scene(pixels, in_bands, bandmap, lines, cond=cond,
                  sigma_max=sigma_max, level=level, seed=seed)
    scene.signatures = signatures(bandmap, level, targets, contrast, seed + 7)
    if plume is None:
        plume = range(pixels * 3 // 8, pixels * 5 // 8)
    rng = np.random.default_rng(seed + 13)
    for line in range(train_lines, lines):
        for pixel in plume:
            scene.mix(line, pixel, scene.signatures[0],
                      float(rng.uniform(excl_threshold, threshold)), 0)
    return scene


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
