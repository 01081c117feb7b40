"""Reference values for the eigensolver tests: ensembles, exact Gram matrices and float64 results."""

import numpy as np
import scipy.linalg

UNIT_ROUNDOFF = 2.0 ** -24
# error growth allowed per sweep, in units of roundoff times the padded size
SWEEP_FACTOR = 8.0


def ensemble(rng, pixels, frames, kind="random", amplitude=2000):
    """Complex 16+16-bit pixels, one column per frame."""
    if kind == "zero":
        return np.zeros((pixels, frames), dtype=np.int64), np.zeros((pixels, frames), dtype=np.int64)
    if kind == "random":
        re = rng.integers(-amplitude, amplitude + 1, size=(pixels, frames))
        im = rng.integers(-amplitude, amplitude + 1, size=(pixels, frames))
        return re, im
    if kind == "rank_one":
        base_re = rng.integers(-amplitude, amplitude + 1, size=pixels)
        base_im = rng.integers(-amplitude, amplitude + 1, size=pixels)
        re = np.repeat(base_re[:, None], frames, axis=1)
        im = np.repeat(base_im[:, None], frames, axis=1)
        return re, im
    if kind == "permuted":
        # every frame holds the same pixel values in another order: equal diagonals
        base_re = rng.integers(-amplitude, amplitude + 1, size=pixels)
        base_im = rng.integers(-amplitude, amplitude + 1, size=pixels)
        columns = [np.roll(np.arange(pixels), shift) for shift in range(frames)]
        re = np.stack([base_re[order] for order in columns], axis=1)
        im = np.stack([base_im[order] for order in columns], axis=1)
        return re, im
    if kind == "orthogonal":
        # frames on disjoint pixels, so the Gram matrix is diagonal
        re = np.zeros((pixels, frames), dtype=np.int64)
        im = np.zeros((pixels, frames), dtype=np.int64)
        for frame in range(frames):
            re[frame % pixels, frame] = rng.integers(1, amplitude)
            im[frame % pixels, frame] = rng.integers(-amplitude, amplitude)
        return re, im
    if kind == "clutter":
        # strong rank-one clutter with slow phase drift over weak random blood, 50 dB apart
        phase = np.exp(1j * 0.05 * np.arange(frames))
        spatial = rng.standard_normal(pixels) + 1j * rng.standard_normal(pixels)
        clutter = np.outer(spatial, phase) * 30000 / np.abs(spatial).max()
        blood = (rng.standard_normal((pixels, frames)) + 1j * rng.standard_normal((pixels, frames))) * 30000 * 10 ** (-50 / 20)
        total = clutter + blood
        re = np.clip(np.round(total.real), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(total.imag), -32768, 32767).astype(np.int64)
        return re, im
    raise ValueError(kind)


def gram(re, im):
    """Exact G[i][j] = sum_p conj(X[p,i]) X[p,j] as Python integers."""
    frames = re.shape[1]
    re_obj = re.astype(object)
    im_obj = im.astype(object)
    g_re = [[0] * frames for _ in range(frames)]
    g_im = [[0] * frames for _ in range(frames)]
    for i in range(frames):
        for j in range(frames):
            g_re[i][j] = int(np.dot(re_obj[:, i], re_obj[:, j]) + np.dot(im_obj[:, i], im_obj[:, j]))
            g_im[i][j] = int(np.dot(re_obj[:, i], im_obj[:, j]) - np.dot(im_obj[:, i], re_obj[:, j]))
    return g_re, g_im


def as_complex(g_re, g_im):
    return np.array(g_re, dtype=np.float64) + 1j * np.array(g_im, dtype=np.float64)


def eigen_reference(matrix):
    values, vectors = scipy.linalg.eigh(matrix)
    singular = np.linalg.svd(matrix, compute_uv=False)
    return values, vectors, singular


def odd_even_model(matrix, threshold, tolerance, sweep_limit):
    """Float64 model of the ordering, skip and stop rules; returns sweeps and skip count."""
    size = matrix.shape[0]
    padded = size + (size % 2)
    work = np.zeros((padded, padded), dtype=complex)
    work[:size, :size] = matrix
    trace = float(np.real(np.trace(matrix)))
    skips = 0
    sweeps = 0
    largest = 0.0
    while True:
        largest = 0.0
        for step in range(padded):
            first = step % 2
            for p in range(first, padded - 1, 2):
                q = p + 1
                magnitude = abs(work[p, q])
                largest = max(largest, magnitude)
                if magnitude == 0.0 or magnitude < threshold * trace:
                    skips += 1
                    c, sine = 1.0, 0.0
                else:
                    diff = work[q, q].real - work[p, p].real
                    hypot = np.sqrt(diff * diff + 4 * magnitude * magnitude)
                    tangent = 2 * magnitude * (1.0 if diff >= 0 else -1.0) / (abs(diff) + hypot)
                    c = 1 / np.sqrt(1 + tangent * tangent)
                    sine = tangent * c * work[p, q] / magnitude
                rotation = np.array([[c, sine], [-np.conj(sine), c]])
                index = [p, q]
                work[:, index] = work[:, index] @ rotation
                work[index, :] = rotation.conj().T @ work[index, :]
                work[:, index] = work[:, index[::-1]]
                work[index, :] = work[index[::-1], :]
        sweeps += 1
        if largest == 0.0 or largest < tolerance * trace or sweeps >= sweep_limit:
            return sweeps, skips, largest


def spectrum_gram(rng, values, scale=2.0 ** 40):
    """Integer Hermitian matrix round(U diag(values) U^H) x scale for a random unitary U, as 48-bit parts."""
    size = len(values)
    start = rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size))
    unitary, upper = np.linalg.qr(start)
    unitary = unitary * (np.diag(upper) / np.abs(np.diag(upper)))[None, :]
    matrix = (unitary * (np.asarray(values, dtype=np.float64) * scale)[None, :]) @ unitary.conj().T
    matrix = (matrix + matrix.conj().T) / 2
    g_re = [[int(round(matrix[i, j].real)) for j in range(size)] for i in range(size)]
    g_im = [[0 if i == j else int(round(matrix[i, j].imag)) for j in range(size)] for i in range(size)]
    return g_re, g_im
