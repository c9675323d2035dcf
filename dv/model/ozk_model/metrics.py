import numpy as np
from scipy import signal


def nmse_db(y, yd):
    """10 log10(sum |yd - y|^2 / sum |yd|^2)."""
    y = np.asarray(y)
    yd = np.asarray(yd)
    return float(10 * np.log10(np.sum(np.abs(yd - y) ** 2) / np.sum(np.abs(yd) ** 2)))


def band_nmse_db(y, yd, sample_rate, low, high):
    """NMSE counted only over the frequencies from low to high (circular spectra)."""
    frequency = np.fft.fftfreq(len(yd), 1 / sample_rate)
    inside = (frequency >= low) & (frequency <= high)
    error = np.fft.fft(np.asarray(yd) - np.asarray(y))[inside]
    reference = np.fft.fft(np.asarray(yd))[inside]
    return float(10 * np.log10(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2)))


def power_spectrum(y, sample_rate, segment=4096):
    segment = min(segment, len(y))
    freq, psd = signal.welch(y, fs=sample_rate, window="blackmanharris", nperseg=segment,
                             return_onesided=False, scaling="density", detrend=False)
    order = np.argsort(freq)
    return freq[order], psd[order]


def band_power(freq, psd, center, bandwidth):
    inside = np.abs(freq - center) <= bandwidth / 2
    return float(np.sum(psd[inside]))


def aclr_db(y, sample_rate, bandwidth, spacing, center=0.0, segment=4096):
    """Largest adjacent-channel power over main-channel power, in dB.

    Both adjacent channels have the main channel's bandwidth and sit at
    +/- spacing from its center."""
    freq, psd = power_spectrum(y, sample_rate, segment)
    main = band_power(freq, psd, center, bandwidth)
    adjacent = max(band_power(freq, psd, center - spacing, bandwidth),
                   band_power(freq, psd, center + spacing, bandwidth))
    return float(10 * np.log10(adjacent / main))


def verified_peak(samples):
    """Largest I^2 + Q^2 of integer samples, the peak power a committed bank keeps."""
    samples = np.asarray(samples)
    return int(np.max(samples.real.astype(np.int64) ** 2 + samples.imag.astype(np.int64) ** 2))


def peak_floor(live_peak, tolerance):
    """floor(P_live * FLOOR / 2^16), the lowest peak a candidate may be verified at."""
    return (int(live_peak) * int(tolerance)) >> 16
