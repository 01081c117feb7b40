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


# filtered ensemble and lag-one velocity

SAMPLE_BITS = 16
FILTER_COEF_BITS = 24
FILTER_VECTOR_FRACTION_BITS = 15
LAG_BITS = 40
PHASE_BITS = 16


def ranked_vectors(frames, lo, hi):
    # eigenvector columns of ranks lo to hi-1, eigenvalues descending, ties to the lower column
    gram_re, gram_im = gram(frames)
    values, vectors = np.linalg.eigh(gram_re.astype(np.float64) + 1j * gram_im.astype(np.float64))
    order = np.argsort(-values, kind="stable")
    return vectors[:, order[lo:hi]]


def filtered_reference(frames, lo, hi):
    # S V_b V_b^H in float64, S[p, t]
    matrix = to_complex(frames)
    blood = ranked_vectors(frames, lo, hi)
    return (matrix @ blood) @ blood.conj().T


def round_half_up(values):
    return np.floor(np.asarray(values, dtype=np.float64) + 0.5)


def saturate(values, bits):
    return np.clip(values, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def to_samples(values, shift):
    # complex float64 in input units to 16-bit pairs at filter shift s
    scaled = np.asarray(values, dtype=np.complex128) * 2.0 ** shift
    real = saturate(round_half_up(scaled.real), SAMPLE_BITS).astype(np.int64)
    imag = saturate(round_half_up(scaled.imag), SAMPLE_BITS).astype(np.int64)
    return np.stack([real, imag], axis=-1)


def filtered_samples_reference(frames, lo, hi, shift):
    # x[p, t] as (P, N, 2) integers, rounded from the float64 filtered ensemble
    return to_samples(filtered_reference(frames, lo, hi), shift)


def vector_fixed(vectors, fraction_bits, low, high):
    # round to nearest even and saturate; FP32 subnormals are zero
    values = np.asarray(vectors, dtype=np.complex128)
    tiny = float(np.finfo(np.float32).tiny)
    parts = []
    for part in (values.real, values.imag):
        part = np.where(np.abs(part) < tiny, 0.0, part)
        parts.append(np.clip(np.round(part * 2.0 ** fraction_bits), low, high).astype(np.int64))
    return parts


def floor_shift(values, shift):
    # floor(values / 2^shift) on int64 arrays, shift >= 0
    return np.right_shift(values, shift)


def filtered_coefficients(frames, vectors, shift):
    # c_k[p] as (P, K) real and imaginary parts: the 24-bit projection sum Y, kept with 3 + s fraction bits
    real, imag = ensemble_matrix(frames)
    v24_re, v24_im = vector_fixed(vectors, COEF_FRACTION_BITS, -(1 << (COEF_BITS - 1)), (1 << (COEF_BITS - 1)) - 1)
    y_re = real @ v24_re - imag @ v24_im
    y_im = real @ v24_im + imag @ v24_re
    drop = 19 - shift
    c_re = saturate(floor_shift(y_re + (1 << (drop - 1)), drop), FILTER_COEF_BITS)
    c_im = saturate(floor_shift(y_im + (1 << (drop - 1)), drop), FILTER_COEF_BITS)
    return c_re, c_im


def filtered_samples_fixed(frames, vectors, shift):
    # the integer reconstruction for given eigenvector columns V_b (N, K), with 16-bit conjugate vectors
    c_re, c_im = filtered_coefficients(frames, vectors, shift)
    v16_re, v16_im = vector_fixed(vectors, FILTER_VECTOR_FRACTION_BITS, -(1 << 15) + 1, (1 << 15) - 1)

    # X = c conj(V16)^T, rounded by a fixed 18 bits whatever the shift
    x_re = c_re @ v16_re.T + c_im @ v16_im.T
    x_im = c_im @ v16_re.T - c_re @ v16_im.T
    drop = 18
    out_re = saturate(floor_shift(x_re + (1 << (drop - 1)), drop), SAMPLE_BITS)
    out_im = saturate(floor_shift(x_im + (1 << (drop - 1)), drop), SAMPLE_BITS)
    return np.stack([out_re, out_im], axis=-1).astype(np.int64)


def lag_one(samples):
    # exact R = sum over t of x[t+1] conj(x[t]) from (P, N, 2) integer samples
    samples = np.asarray(samples, dtype=np.int64)
    a_re, a_im = samples[:, 1:, 0], samples[:, 1:, 1]
    b_re, b_im = samples[:, :-1, 0], samples[:, :-1, 1]
    r_re = np.sum(a_re * b_re + a_im * b_im, axis=1)
    r_im = np.sum(a_im * b_re - a_re * b_im, axis=1)
    limit = 1 << (LAG_BITS - 1)
    for part in (r_re, r_im):
        if part.min(initial=0) < -limit or part.max(initial=0) >= limit:
            raise OverflowError("lag-one sum outside 40-bit signed")
    return r_re, r_im


def phase_code(r_re, r_im):
    # round(atan2 * 2^15 / pi) modulo 2^16 as a signed 16-bit value, R = 0 gives 0
    r_re = np.asarray(r_re, dtype=np.float64)
    r_im = np.asarray(r_im, dtype=np.float64)
    code = round_half_up(np.arctan2(r_im, r_re) * (1 << (PHASE_BITS - 1)) / np.pi).astype(np.int64)
    code = np.where((r_re == 0) & (r_im == 0), 0, code)
    return ((code + (1 << 15)) & 0xFFFF) - (1 << 15)


def velocity_codes(samples):
    return phase_code(*lag_one(samples))


def code_distance(codes, expected):
    # modular distance in LSB between 16-bit phase codes
    difference = (np.asarray(codes, dtype=np.int64) - np.asarray(expected, dtype=np.int64)) & 0xFFFF
    return np.minimum(difference, 0x10000 - difference)


def lag_one_reference(filtered):
    # float64 R(1) of a complex (P, N) filtered ensemble
    filtered = np.asarray(filtered, dtype=np.complex128)
    return np.sum(filtered[:, 1:] * filtered[:, :-1].conj(), axis=1)


def phase_error_radians(codes, reference):
    # wrapped difference between phase codes and float64 angles
    measured = np.asarray(codes, dtype=np.float64) * np.pi / (1 << 15)
    return np.angle(np.exp(1j * (measured - np.angle(reference))))


def filtered_power(filtered):
    return np.sum(np.abs(np.asarray(filtered, dtype=np.complex128)) ** 2, axis=1)


def complex_samples(samples):
    samples = np.asarray(samples, dtype=np.float64)
    return samples[..., 0] + 1j * samples[..., 1]


def blood_level_shift(frames, lo, hi, full_scale=8192.0):
    # the largest shift that keeps the float64 filtered ensemble's peak below full_scale
    peak = float(np.max(np.abs(filtered_reference(frames, lo, hi)), initial=0.0))
    if peak == 0.0:
        return 0
    return int(np.clip(np.floor(np.log2(full_scale / peak)), -16, 15))


def reconstruction_extra_cycles(tiles, frames, selected):
    # bound on the cycles the reconstruction adds to a job
    return tiles * (-(-frames // 2) * max(selected, 128) + 64)
