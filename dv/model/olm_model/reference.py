import numpy as np
import scipy.linalg


def as_complex(re, im=None):
    if im is None:
        return np.asarray(re, dtype=np.complex128)
    return np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)


def hermitian_inverse(a):
    """Inverse of a Hermitian matrix, by Cholesky when it is positive definite."""
    try:
        factor = scipy.linalg.cho_factor(a, check_finite=False)
    except np.linalg.LinAlgError:
        return np.linalg.inv(a)
    return scipy.linalg.cho_solve(factor, np.eye(len(a)), check_finite=False)


def mmse(h, nvar):
    """Uplink MMSE for an antennas x layers channel h and noise variance nvar.

    Returns the weights W = (H^H H + nvar I)^-1 H^H (layers x antennas), the
    diagonal mu_k = [W H]_kk, the unbiasing gains 1/mu_k and the post-detection
    noise variance of the unbiased estimate, 1/mu_k - 1 (unit-power symbols).
    """
    h = as_complex(h)
    layers = h.shape[1]
    a = h.conj().T @ h + nvar * np.eye(layers)
    a_inv = hermitian_inverse(a)
    w = a_inv @ h.conj().T
    if nvar > 0:
        mu = 1.0 - nvar * np.real(np.diag(a_inv))
    else:
        mu = np.real(np.einsum("ka,ak->k", w, h))
    with np.errstate(divide="ignore", invalid="ignore"):
        gain = 1.0 / mu
    return {"a": a, "a_inv": a_inv, "w": w, "mu": mu, "gain": gain, "nvar_post": gain - 1.0}


def mmse_unbiased_weights(h, nvar):
    result = mmse(h, nvar)
    return result["w"] * result["gain"][:, None]


def detect(h, nvar, y):
    """Unbiased MMSE estimates for received vectors y (subcarriers x antennas)."""
    w = mmse_unbiased_weights(h, nvar)
    return as_complex(y) @ w.T


def rzf(h_dl, alpha, power=None):
    """Downlink RZF precoder P = H^H (H H^H + alpha I)^-1 for a layers x antennas channel.

    With power given, P is scaled by one real factor so that its largest antenna
    row power sum_k |P[a, k]|^2 equals power.
    """
    h_dl = as_complex(h_dl)
    layers = h_dl.shape[0]
    a = h_dl @ h_dl.conj().T + alpha * np.eye(layers)
    p = h_dl.conj().T @ hermitian_inverse(a)
    scale = 1.0
    if power is not None:
        row_power = np.sum(np.abs(p) ** 2, axis=1)
        scale = np.sqrt(power / np.max(row_power))
    return p * scale, scale


def error_db(estimate, reference, axis=None):
    """Error vector power relative to reference power, in dB."""
    estimate = as_complex(estimate)
    reference = as_complex(reference)
    error = np.sum(np.abs(estimate - reference) ** 2, axis=axis)
    power = np.sum(np.abs(reference) ** 2, axis=axis)
    with np.errstate(divide="ignore"):
        return 10.0 * np.log10(error / power)


def precode(h_dl, alpha, power, s):
    """Float64 RZF antenna samples for layer symbols s (subcarriers x layers).

    The precoder is scaled so that its strongest antenna has row power power.
    """
    p, _ = rzf(h_dl, alpha, power)
    return as_complex(s) @ p.T
