"""Reference values for the eigensolver tests: ensembles, exact Gram matrices and float64 results."""

import struct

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


def odd_even_state(matrix, threshold, sweeps):
    """Float64 A and V after the given number of sweeps, both in store position order."""
    size = matrix.shape[0]
    padded = size + (size % 2)
    work = np.zeros((padded, padded), dtype=complex)
    work[:size, :size] = matrix
    vectors = np.eye(padded, dtype=complex)
    trace = float(np.real(np.trace(matrix)))
    for _ in range(sweeps):
        for step in range(padded):
            for p in range(step % 2, padded - 1, 2):
                q = p + 1
                magnitude = abs(work[p, q])
                if magnitude == 0.0 or magnitude < threshold * trace:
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
                vectors[:, index] = vectors[:, index] @ rotation
                work[:, index] = work[:, index[::-1]]
                work[index, :] = work[index[::-1], :]
                vectors[:, index] = vectors[:, index[::-1]]
    return work, vectors


# save image: the upper triangle of A by blocks row by row, then every block of V row by row, 32 bytes per block
BLOCK_BYTES = 32
BEAT_BYTES = 64
HEADER_BYTES = 256


def image_blocks(size):
    """(store, a, b) of every block in image order, store 0 for A and 1 for V."""
    count = (size + 1) // 2
    order = [(0, a, b) for a in range(count) for b in range(a, count)]
    order += [(1, a, b) for a in range(count) for b in range(count)]
    return order


def save_bytes(size):
    """Bytes of the save area, header and padding included."""
    blocks = len(image_blocks(size))
    return HEADER_BYTES + 256 * ((blocks + 7) // 8)


def block_bytes(words, a, b, spare):
    """One block from a function (i, j) -> 64-bit word {imaginary, real}; quarter 2r+s at byte 8(2r+s)."""
    out = b""
    for quarter in range(4):
        r, s = quarter >> 1, quarter & 1
        value = 0 if (spare and quarter == 2) else words(2 * a + r, 2 * b + s)
        out += struct.pack("<Q", value & (2 ** 64 - 1))
    return out


def save_image(a_words, v_words, size):
    """Block part of the save image from the raw FP32 words of A and V by store position, as 512-bit beats."""
    data = b""
    for store, a, b in image_blocks(size):
        words = (lambda i, j: v_words[i][j]) if store else (lambda i, j: a_words[i][j])
        data += block_bytes(words, a, b, spare=(store == 0 and a == b))
    if len(data) % BEAT_BYTES:
        data += bytes(BEAT_BYTES - len(data) % BEAT_BYTES)
    return [int.from_bytes(data[k:k + BEAT_BYTES], "little") for k in range(0, len(data), BEAT_BYTES)]


def from_word(word):
    real, imaginary = struct.unpack("<ff", struct.pack("<Q", word & (2 ** 64 - 1)))
    return complex(real, imaginary)


def unpack_image(beats, size):
    """A (upper triangle, spare quarters left out) and V as complex arrays from the block beats of an image."""
    padded = size + (size % 2)
    data = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)
    a_store = np.zeros((padded, padded), dtype=complex)
    v_store = np.zeros((padded, padded), dtype=complex)
    spares = []
    for index, (store, a, b) in enumerate(image_blocks(size)):
        block = data[index * BLOCK_BYTES:(index + 1) * BLOCK_BYTES]
        for quarter in range(4):
            r, s = quarter >> 1, quarter & 1
            word = struct.unpack("<Q", block[8 * quarter:8 * quarter + 8])[0]
            if store == 0 and a == b and quarter == 2:
                spares.append(word)
                continue
            (v_store if store else a_store)[2 * a + r, 2 * b + s] = from_word(word)
    return a_store, v_store, spares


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
