"""Two-lane training path: a long 2048-point PPDU with the decoder ready, then stalled."""

N_FFT = 2048
CP = N_FFT // 16
SAMPLES_PER_US = 320
N_SYM = 24

# One LLR beat per tone at 4x4 4096-QAM, so the framer FIFOs give the least
# cover and the reader gains the least per symbol after a stall
LONG = {"n_ss": 4, "modulation": "qam4096", "cp": "1/16", "n_sym": N_SYM}
READY = {"bw": 320, "snr_db": 40.0, "taps": 8, "ppdus": [LONG]}

# The stall starts 4.2 us (1512 cycles) after the last sample of data symbol
# d, about where the reader starts that symbol's data tones by the
# architecture's latency estimate. The case gives it from the PPDU's end.
READ_LEAD_US = 4.2


def stall(symbol, us):
    from_end = (symbol + 1 - N_SYM) * (N_FFT + CP) / SAMPLES_PER_US + READ_LEAD_US
    return {"ppdu": 0, "from_end_us": round(from_end, 3), "us": us}


# A release up to about 11 us late still leaves the ingress buffer 4080
# samples of lag (bank release 540 cycles ahead, window start N/2 behind), so
# the two shorter stalls must not overflow. The 10 us stall may, and the 30 us
# stall must, which then ends the soft bits with one abort beat.
CASES = {
    "ready_320": dict(READY, seed=101),
    "stall_2us_320": dict(READY, seed=101, llr_hold=stall(1, 2.0)),
    "stall_5us_320": dict(READY, seed=101, llr_hold=stall(1, 4.7)),
    "stall_10us_320": dict(READY, seed=101, llr_hold=stall(12, 10.0),
                           ppdus=[dict(LONG, may_overflow=True)]),
    "overflow_320": dict(READY, seed=101, llr_hold=stall(12, 30.0), abort_beats=1,
                         ppdus=[dict(LONG, must_overflow=True)]),
}
