import numpy as np
import scipy.linalg

GRAM_BITS = 48
COEF_FRACTION_BITS = 22
COEF_BITS = 24


def ensemble_matrix(frames):
    frames = np.asarray(frames)
    if np.iscomplexobj(frames):
        real = np.round(frames.real).astype(np.int64)
        imag = np.round(frames.imag).astype(np.int64)
    else:
        frames = frames.astype(np.int64)
        real = frames[..., 0]
        imag = frames[..., 1]
    return real.T, imag.T


def gram(frames):
    # X[p, t], G = X^H X, exact in int64 (16-bit pixels over at most 32768 pixels stay below 2^46)
    real, imag = ensemble_matrix(frames)
    gram_re = real.T @ real + imag.T @ imag
    gram_im = real.T @ imag - imag.T @ real
    limit = 1 << (GRAM_BITS - 1)
    for part in (gram_re, gram_im):
        if part.min(initial=0) < -limit or part.max(initial=0) >= limit:
            raise OverflowError("gram entry outside 48-bit signed")
    return gram_re, gram_im


def gram_upper(frames):
    gram_re, gram_im = gram(frames)
    size = gram_re.shape[0]
    return {(i, j): (int(gram_re[i, j]), int(gram_im[i, j])) for i in range(size) for j in range(i, size)}


def is_hermitian(gram_re, gram_im):
    return bool(np.array_equal(gram_re, gram_re.T) and np.array_equal(gram_im, -gram_im.T))


def to_complex(frames):
    real, imag = ensemble_matrix(frames)
    return real.astype(np.float64) + 1j * imag.astype(np.float64)


def eigen_decomposition(frames, method="eigh"):
    matrix = to_complex(frames)
    if method == "eigh":
        gram_re, gram_im = gram(frames)
        values, vectors = scipy.linalg.eigh(gram_re.astype(np.float64) + 1j * gram_im.astype(np.float64))
        order = np.argsort(values)[::-1]
        return values[order], vectors[:, order]
    if method == "svd":
        _, singular, vh = np.linalg.svd(matrix, full_matrices=True)
        values = np.zeros(matrix.shape[1])
        values[:singular.size] = singular ** 2
        return values, vh.conj().T
    raise ValueError("method is eigh or svd")


def power_doppler_reference(frames, lo, hi, method="eigh"):
    matrix = to_complex(frames)
    frame_count = matrix.shape[1]
    if not 0 <= lo < hi <= frame_count:
        raise ValueError("cutoffs need 0 <= lo < hi <= N")
    _, vectors = eigen_decomposition(frames, method)
    projection = matrix @ vectors[:, lo:hi]
    return np.sum(np.abs(projection) ** 2, axis=1)


def power_doppler_quantized(frames, lo, hi, method="eigh"):
    # coefficients rounded to 24-bit fixed point as the projection uses them, sums in float64
    matrix = to_complex(frames)
    _, vectors = eigen_decomposition(frames, method)
    scale = float(1 << COEF_FRACTION_BITS)
    limit = (1 << (COEF_BITS - 1)) - 1
    coef = vectors[:, lo:hi]
    coef_re = np.clip(np.round(coef.real * scale), -limit - 1, limit) / scale
    coef_im = np.clip(np.round(coef.imag * scale), -limit - 1, limit) / scale
    projection = matrix @ (coef_re + 1j * coef_im)
    return np.sum(np.abs(projection) ** 2, axis=1)


def nrmse_db(measured, reference):
    measured = np.asarray(measured, dtype=np.float64)
    reference = np.asarray(reference, dtype=np.float64)
    if measured.shape != reference.shape:
        raise ValueError("shape mismatch")
    if not np.all(np.isfinite(measured)):
        return float("inf")
    error = np.linalg.norm(measured - reference)
    scale = np.linalg.norm(reference)
    if scale == 0.0:
        return float("-inf") if error == 0.0 else float("inf")
    if error == 0.0:
        return float("-inf")
    return float(20.0 * np.log10(error / scale))


def trace_check(values, gram_re):
    trace = float(np.trace(gram_re))
    return abs(float(np.sum(values)) - trace) / max(abs(trace), 1.0)


def orthonormal_error(vectors):
    size = vectors.shape[1]
    return float(np.max(np.abs(vectors.conj().T @ vectors - np.eye(size))))


# fp32

def fp32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def fp32_from_bits(bits):
    values = np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float32)
    return flush_subnormal(values)


def flush_subnormal(values):
    values = np.asarray(values, dtype=np.float32)
    tiny = np.finfo(np.float32).tiny
    return np.where(np.abs(values) < tiny, np.float32(0.0), values).astype(np.float32)


# synthetic ensembles

def synthetic_ensemble(pixels, frames, rng, clutter_to_blood_db=50.0, clutter_rank=2, full_scale=12000.0,
                       noise=0.5):
    # slow clutter of low rank plus decorrelated blood, quantized to 16-bit pixels
    time = np.arange(frames)
    clutter = np.zeros((pixels, frames), dtype=np.complex128)
    for rank in range(clutter_rank):
        spatial = rng.standard_normal(pixels) + 1j * rng.standard_normal(pixels)
        drift = np.exp(2j * np.pi * 0.002 * (rank + 1) * time)
        clutter += (0.5 ** rank) * spatial[:, None] * drift[None, :]
    clutter *= full_scale / (4.0 * np.sqrt(np.mean(np.abs(clutter) ** 2)))

    mask = rng.random(pixels) < 0.3
    doppler = rng.uniform(0.1, 0.4, size=pixels)
    blood = (rng.standard_normal((pixels, frames)) + 1j * rng.standard_normal((pixels, frames)))
    blood *= np.exp(2j * np.pi * doppler[:, None] * time[None, :]) * mask[:, None]
    blood_rms = np.sqrt(np.mean(np.abs(blood) ** 2)) or 1.0
    clutter_rms = np.sqrt(np.mean(np.abs(clutter) ** 2))
    blood *= clutter_rms * 10.0 ** (-clutter_to_blood_db / 20.0) / blood_rms

    total = clutter + blood + noise * (rng.standard_normal(clutter.shape) + 1j * rng.standard_normal(clutter.shape))
    real = np.clip(np.round(total.real), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(total.imag), -32768, 32767).astype(np.int64)
    return np.stack([real.T, imag.T], axis=-1)


def ensemble_frames(frame_list, index, size, hop):
    start = index * hop
    if start + size > len(frame_list):
        raise ValueError("ensemble not yet complete")
    return np.stack(frame_list[start:start + size])
