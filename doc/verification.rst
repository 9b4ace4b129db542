Verification
============

Reference model
---------------

The reference model in ``dv/model/`` is a NumPy and SciPy implementation of
the air interface page and the receiver algorithm of the specification. It was
written from the documents alone, without the RTL. It has four parts.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``air.py``
     - numerology, S9 and S7 sequences, LTF, STF and pilot values, Gray
       mapping, header CRC and coding
   * - ``tx.py``
     - PPDU transmitter for 1 to 4 streams, every modulation, CP and
       bandwidth, with the ground truth (bits, header, constellation points)
   * - ``channel.py``
     - 4x4 Rayleigh multipath, sampling offset, CFO, AWGN, dead antenna,
       truncation, gaps, 12-bit quantization and the valid pattern
   * - ``rx.py``
     - double-precision receiver with optional quantization points, and a
       genie mode that takes the true ``T0`` and CFO
   * - ``stimulus.py``
     - writes the stimulus and expected files of one case
   * - ``accuracy.py``
     - the runs behind the accuracy page

The receiver follows the specification step by step: detection by the
lag N/16 autocorrelation with the packet detector's plateau and run end,
fine timing by the 256-sample quadrant reference and the energy rule for
``T0``, the fine CFO from the two correlation peaks, windows N/64 samples
before ``T0``, and then the nine steps of the channel estimation in floating
point. The delay ramp and its coherence come
from LTF1, the residual CFO and slope from ``sum Z[k] Z[-k]`` and
``sum Z[k] Z*[k - D]``, the header pass from the plain average of the copies,
the MIMO pass from the derotated, despread MLTF, and the noise variance of
both from the noise pass. Both passes are smoothed with weights 1/4, 1/2,
1/4 and end tones left alone. They keep the ramp removed, so the predicted
phase of each window takes it off the equalized tones together with the
residual CFO and slope. MMSE weights with unbiasing and
the SINR of the specification, pilot tracking of common phase and slope per
symbol and the max-log soft bit formula follow. The equalized tones are
saturated to the 16-bit I and Q of the Q8 grid where the design saturates
them, after the detector and again after the tracker's rotation, and the
soft bits are taken from the saturated tones.

Stimulus is generated per case into the build folder and never committed:

.. code-block:: none

   python3 -m dv.model.stimulus --case one_stream.bpsk_80 --out build/top/bpsk_80
   python3 -m dv.model.stimulus --list

A short case takes under a second of processor time, most of it Python's
and NumPy's start-up. The table gives the processor time of the longer
cases, measured with the generator alone on the shared machine. Cases with
a sampling offset spend most of their time resampling, because the
windowed-sinc kernel is evaluated afresh for every output sample.

.. list-table:: Stimulus generation, processor time
   :header-rows: 1

   * - Test
     - Case
     - Time (s)
   * - ``make test-top_bpsk_80``
     - one stream, 2 PPDUs at 80 MHz
     - 0.7
   * - ``make test-top_accuracy_fast_320``
     - 2 PPDUs of 6 symbols, 4x4 4096-QAM, 2048 points, -20 ppm
     - 4.9
   * - ``make test-top_throughput``
     - one PPDU of 200 symbols, 4x4 4096-QAM, 2048 points
     - 9.2
   * - ``make test-top_mid_throughput_320``
     - the same with midambles every 16
     - 12.0
   * - ``make test-top_mid_accuracy_320``
     - 200 symbols with midambles every 32
     - 12.4
   * - ``make test-top_mid_doppler_320``
     - the same at 100 Hz Doppler, then without midambles
     - 13.7 and 13.4
   * - ``make test-top_drift_fast_320``
     - one stream, 512 symbols at -20 ppm, 74 taps
     - 59.9

A case name is ``<set>.<case>``, where the set is a file in
``dv/tests/cases/`` holding a dictionary ``CASES`` of case descriptions. The
keys of a case are listed in ``dv/model/stimulus.py`` (``DEFAULTS`` and
``PPDU_DEFAULTS``). Most describe the channel and the PPDUs. A few describe
what the testbench does around them:

.. list-table::
   :header-rows: 1

   * - Key
     - Effect
   * - ``cfo_hz``
     - one CFO for every PPDU, or a list with one per PPDU
   * - ``snr_db``
     - one SNR for every PPDU, or, with ``preamble_dbfs``, a list with one
       per PPDU. Each PPDU's SNR is taken over its own power, and its noise
       starts at the end of the PPDU before it, so the gap ahead of a PPDU
       carries its noise
   * - ``then``
     - a second carrier, given as overrides of the case keys (``bw``,
       ``lead_us``, ``ppdus``, ``seed``). Its samples follow the first
       carrier's in the same file, and the testbench commits it in the
       middle of the first carrier's last PPDU
   * - ``llr_hold``
     - one decoder stall: ``ppdu``, ``from_end_us`` (start relative to that
       PPDU's last sample) and ``us`` (length)
   * - ``rpt_hold``
     - the report reader is held until every PPDU has ended
   * - ``hdr_answer`` (per PPDU)
     - ``on_time``, ``late`` (after the timeout, inside the next PPDU's
       request) or ``none``; the last two expect reason 3
   * - ``hdr_fields`` (per PPDU)
     - header fields sent in place of the PPDU's own (``n_ss``,
       ``modulation``, ``cp``, ``n_sym``) over the same waveform. A field out
       of range expects reason 2
   * - ``may_overflow`` (per PPDU)
     - an overflow (reason 4) is allowed in place of the expected reason
   * - ``must_overflow`` (per PPDU)
     - the PPDU must end with an overflow (reason 4)
   * - ``profile``, ``fading``
     - the power delay profile (``exponential``, ``uniform`` or a list of
       tap powers, zeros allowed), and ``phase`` to keep every tap at its
       power with a random phase instead of Rayleigh fading
   * - ``ideal_check``
     - bound the tap EVM by the ideal-timing model as well (below). By
       default this holds for the accuracy target's conditions: 40 dB SNR,
       16 exponential taps, four streams on four live antennas
   * - ``ideal_margin_db``
     - the margin of the ideal-timing bound in dB, 0.5 by default
   * - ``t0_truth_check``
     - check the reported ``T0`` against the true first path, for channels
       on which the specification bounds that error in samples
   * - ``t0_truth_range``
     - the lowest and highest ``T0`` less the true first path that this
       check allows, in place of the compact channel's -2 to 1
   * - ``lone_stfs``
     - STFs with nothing behind them, each given as the PPDU that follows
       it, the samples of noise between its end and that PPDU's STF, and its
       level in dBFS. Each goes through a flat channel of random phase per
       antenna. Every one must end as a false alarm (testbench page)
   * - ``cut_symbol`` (per PPDU)
     - the transmitter stops at the first sample of this data symbol, and
       the PPDU must end with reason 5 and an abort beat after the last beat
       of the symbol before
   * - ``may_miss`` (per PPDU)
     - the PPDU may go undetected, with no header request and no report, in
       place of being received
   * - ``hdr_after`` (per PPDU)
     - the header answer's first cycle, counted in cycles from the cycle in
       which the request's last beat is accepted
   * - ``hdr_timeout`` (per PPDU)
     - ``HDR_TIMEOUT`` written a quarter symbol before the PPDU's STF
   * - ``enable_off_stf``, ``enable_on_stf`` (per PPDU)
     - ``CTRL.ENABLE`` written 0 and then 1 when these samples of the
       PPDU's STF arrive

   * - ``channel`` (per PPDU)
     - a shaped channel in place of the case's Rayleigh taps: ``null``
       (two equal taps one sample apart, ``H(k) = h (1 - exp(-j 2 pi (k -
       tone) / N))`` on every antenna pair), ``correlated`` (flat, each
       column from 1 on is column 0 plus ``share`` times a Rayleigh column
       of its own), ``unitary`` (flat, a random unitary matrix) or
       ``uniform`` (``taps`` Rayleigh taps of equal mean power at delays 0
       to ``taps - 1``, unit total power per antenna pair)
   * - ``t0_spread``
     - the longest delay of a channel of many equal paths, on which ``T0``
       may sit on any path. The model's ``T0`` pairs with a PPDU up to this
       many samples after its first path, and the report's ``T0`` may lie
       this far from the model's and its CFO a quarter of a tone (testbench page,
       section Dense channel tests)
   * - ``preamble_dbfs``, ``noise_lsb``
     - every antenna's preamble (STF and LTF) at this level in place of
       ``level_dbfs``, and the noise in LSB rms per antenna in place of
       ``snr_db``
   * - ``sure_mismatch_fraction``
     - the share of sure soft bits allowed of the wrong sign, and of soft
       bits at twice the limit allowed unsaturated, 0.001 by default
   * - ``hdr_zero_tone``
     - a tone whose smoothed header estimate, in the model and at the
       scale of the FFT's bins, must lie within 0.45 LSB of zero in both
       parts on every active antenna, so that the design rounds it to
       zero. The stimulus stops with an error when the draw misses this.

Stimulus file formats
---------------------

Every file is plain text with one record a line and fields separated by one
space. Numbers are decimal unless the format says hex. Hex fields carry no
``0x`` prefix and can be read by ``$fscanf`` with ``%h``. PPDUs are numbered
from 0 in the order they are sent, which is the block's PPDU number when
nothing is lost and no earlier PPDU was seen since reset.

``samples.hex`` holds one line per clock cycle, a single 25-digit hex word.
Its top digit is the ``i_s_tvalid`` value and the other 24 digits are
``i_s_tdata`` in the interface page's packing. Cycles without a sample read
``0`` followed by 24 zeros. The testbench drives line ``c`` in the ``c``-th
cycle after reset, and it can load the file with ``$readmemh`` into a
100-bit array or stream it with ``$fscanf``. The valid pattern repeats every
9 cycles, and cycle ``c`` carries a sample when
``floor((c + 1) R / 9) > floor(c R / 9)``, with ``R`` = 2, 4 or 8 at 80, 160
or 320 MHz. Gaps between PPDUs carry noise samples, never idle cycles, and
the file starts with at least 8 us of noise. Sample counts in the other
files count the valid lines from 0.

``ppdu.txt`` holds one line per PPDU sent:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - index
     - PPDU number from 0
   * - hdr
     - the 48 header bits as 12 hex digits, ``h[j]`` in bit ``j``
   * - n_ss, modulation, cp, n_sym, ldpc
     - header fields as sent (codes of the air interface page)
   * - reason
     - expected report reason of the interface page (0 received)
   * - t0
     - true ``T0`` in samples (first path, sampling offset included)
   * - last
     - sample count of the PPDU's last sample
   * - bw
     - bandwidth code of the PPDU's carrier
   * - alt_reason
     - a second reason that the PPDU may end with, -2 if it may go
       undetected, or -1
   * - hdr_latency
     - cycles from the cycle of the request's last beat to the first cycle
       of the answer, 0 for the testbench's default and -1 for no answer

``report.txt`` holds the model's report fields, one line per PPDU:
``index rssi_qdb snr_qdb0 snr_qdb1 snr_qdb2 snr_qdb3 cfo ltf_cnt t0_tol
cfo_tol``. These are the report record's fields as the interface page
defines them (``cfo`` as a signed decimal NCO step), computed by the
non-genie model, followed by the ``ltf_cnt`` and ``cfo`` tolerances at the
PPDU's sample rate. The testbench compares the other fields within the
tolerances in ``summary.txt``.

``llr.txt`` holds one line per symbol and stream whose soft bits leave the
block: ``index kind dsym stream n_bits tx sign sure sat``. The kind is 2 for the
HDR symbol (stream 0, soft bits on the header request port) and 7 for DATA.
``tx``, ``sign``, ``sure`` and ``sat`` are hex numbers of ``n_bits`` bits, with soft
bit ``n`` of the symbol in bit ``n``, which is bit ``n mod 48`` of beat
``n / 48``. ``tx`` holds the bits sent (for HDR the whitened bits
``c[t]``), ``sign`` is 1 where the model's soft bit is negative, and ``sure``
is 1 where the model's equalized tone lies further from that bit's decision
boundary than ``sure_margin`` times the tone's noise per axis,
``1 / sqrt(2 SINR)``, on the unit-power scale. The model's soft bit here is
the specification's, rounded and then saturated. A soft bit that rounds to 0
says nothing about the bit (``LLR = ln(P(b = 0) / P(b = 1))`` is 0), so it
is never sure. The testbench must find the sign of every sure soft bit equal
to the model's, allowing ``sure_mismatch_max`` disagreements. ``sat`` is 1
where a sure soft bit of the model is at least twice the saturation limit
before rounding (zero for HDR), and the design must put out +-127 there,
allowing ``sat_mismatch_max`` exceptions.

``eq.txt`` holds one line per data tone of every HDR and DATA symbol, in the
debug tap's order: ``index kind dsym tone`` then the model's equalized tone
of streams 0 to 3 as I and Q pairs, then the ideal points of streams 0 to 3
as I and Q pairs, all on the Q8 grid and rounded to integers. The model's
tones are within the tap's 16 bits. Absent streams read 0. The testbench
computes the design's EVM over the DATA lines of received PPDUs as
``10 log10(sum |x - ideal|^2 / sum |ideal|^2)`` over every present stream,
and checks it against ``evm_limit_db`` and, where the summary gives it,
``evm_ideal_limit_db``.

``track.txt`` comes only with a case that sets the decision-directed update
of a PPDU. It holds one line per PPDU sent, ``index word during skipped
near``. ``word`` is the ``TRACK`` value (``UPDATE_EN`` in bit 0, ``MU`` in
bits 7:4, decimal) that the PPDU must be detected with, and ``during`` a
second value that the testbench writes in the middle of the PPDU, or -1.
``skipped`` is the model's count of data tones that the gate skipped in the
PPDU's updated symbols, the count that ``CNT_TRACK_SKIP`` gives, and
``near`` how many of the gated or passed tones had their lowest SINR within
0.5 dB of the threshold. Both are -1 where the model does not receive the
PPDU, and 0 for a PPDU with the update off. Without the file the testbench
leaves ``TRACK`` at its reset value (update off).

``summary.txt`` holds ``key value`` lines, every value a number:

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - bw, ant_mask, llr_shift, smooth_off
     - register settings the testbench must program before enabling
   * - n_ppdu, cycles
     - PPDUs and lines in ``samples.hex``
   * - repeat
     - times the testbench plays ``samples.hex`` back to back, PPDU indices
       continuing modulo ``n_ppdu``
   * - evm_model_db
     - the model's EVM over the same tones
   * - evm_limit_db
     - ``evm_model_db`` plus 0.5 dB
   * - evm_ideal_db
     - EVM over the same tones of the ideal-timing model (every received
       PPDU again with ``T0`` on the true first path, the acquired CFO and
       header)
   * - evm_ideal_limit_db
     - ``evm_ideal_db`` plus ``ideal_margin_db`` (0.5 dB by default), only
       on cases with ``ideal_check``
   * - t0_truth_early, t0_truth_late
     - the reported ``T0`` may lie this many samples before and after the
       true first path (2 and 1, the specification's bound on a compact
       channel, unless the case gives ``t0_truth_range``), only on cases
       with ``t0_truth_check``
   * - sure_margin, sure_mismatch_max, sat_bits, sat_mismatch_max
     - as in ``llr.txt``
   * - sure_bits
     - the model's sure soft bits over the whole case, to which the testbench
       scales ``sure_mismatch_max`` by the share it compared
   * - doppler_hz, midambles
     - the channel's maximum Doppler and the midambles of the PPDUs that are
       expected to be received (only when a PPDU has midambles or the
       channel moves)
   * - evm_blocks, evm_block<b>_db
     - the number of blocks of 32 data symbols and the model's EVM over
       each, with midambles used
   * - evm_nomid_db, evm_nomid_block<b>_db
     - the same with the preamble's weights kept for the whole PPDU
   * - track_samples, evm_tail_symbols, evm_tail_model_db
     - samples per pass of ``samples.hex``, for the testbench's ``TRACK``
       writes, and the model's EVM over the last 32 data symbols of each
       PPDU (only in cases with ``track.txt``, midambles or a moving
       channel)
   * - t0_tol, cfo_tol, rssi_tol_qdb, snr_tol_qdb
     - allowed absolute differences from ``report.txt``
   * - seed
     - the case seed
   * - rpt_hold
     - 1 if the report reader is held until every PPDU has ended
   * - bw_next, commit_at
     - second carrier's bandwidth code and the sample count at which the
       testbench commits it (only with a second carrier)
   * - llr_hold_at, llr_hold_cycles
     - sample count at which the decoder stall starts and its length in
       cycles (only with a stall)
   * - smoothed
     - PPDUs whose channel estimate the model smoothed (not read by the
       testbench)
   * - overlap
     - 1 if every PPDU's STF must enter before the previous PPDU's TLAST
   * - irq_enable, abort_beats
     - ``IRQ_ENABLE`` for the run and the abort beats it must show (only
       when the case gives them)

Test cases
----------

The cases live in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1

   * - Set
     - Cases
   * - ``one_stream``
     - one stream at 80, 160 and 320 MHz, BPSK to 64-QAM, CP 1/4 and 1/16,
       short PPDUs back to back with 16 us gaps, 30 to 40 dB SNR, a few taps
   * - ``mimo``
     - 4x4 4096-QAM at 40 dB SNR on 16-tap Rayleigh channels (the accuracy
       target) at 80 and 320 MHz, with and without +-20 ppm, a short
       3-symbol version at 80 MHz, 2 streams of 16-QAM, 2 and 3 streams at
       160 MHz, and the throughput run (one 200-symbol PPDU played 50 times)
   * - ``corner``
     - CFO at +1.25 and -1.26 MHz, a sweep of six PPDUs at +-1.24, +-1.25
       and +-1.26 MHz, a dead antenna, a rank-deficient channel, a PPDU cut
       short, a bad header CRC, the delay-spread limit at 80 MHz and CP 1/16
       with -20 ppm, back-to-back PPDUs with no gap
   * - ``flow``
     - late and missing header answers, six PPDUs with the report reader
       held, a change from 80 to 160 MHz committed during a PPDU, three
       PPDUs in flight behind a 150 us decoder stall, and a 48 us stall
       over the end of one PPDU and the start of the next
   * - ``targets``
     - one stream of 16-QAM at each CP and bandwidth, 4 streams of 64-QAM at
       160 MHz, and 4x4 4096-QAM at 320 MHz played back to back, 5 times
       with 60 symbols and 50 times with 200 symbols
   * - ``review``
     - the design review's cases: 4x4 4096-QAM at 40 dB and +-20 ppm at 80
       and 320 MHz, one 16-tap channel smoothed and with ``SMOOTH_OFF``, a
       uniform 19-tap channel at the 80 MHz CP 1/16 delay-spread limit,
       three one-symbol PPDUs at 320 MHz, the SNR report at 30 dB and
       +-20 ppm at 320 MHz, 64-symbol PPDUs at +-20 ppm at the limit, and a
       45 us decoder stall over the end of a 12-symbol PPDU
   * - ``timing``
     - fine timing at 2048 points: the design review's two-path channel (a
       third of the power 60 samples ahead of the stronger path), 512-symbol
       PPDUs at +-20 ppm on a uniform 74-tap channel at the CP 1/16
       delay-spread limit, two 6-symbol 4x4 4096-QAM PPDUs at +-20 ppm on
       16 taps, and the PPDU of ``review.snr_320_slow`` drawn with seed 302
   * - ``two_lane``
     - one 24-symbol PPDU of 4x4 4096-QAM at 320 MHz and CP 1/16, 40 dB,
       8 taps, with the decoder always ready, stalled for 2 or 4.7 us from
       data symbol 1, or stalled for 10 or 30 us from data symbol 12
   * - ``track``
     - the decision-directed update on 4x4 16-tap channels at 40 dB over 200
       data symbols at 2048 points (static and 100 Hz, 4096-QAM with
       M = 32, and 64-QAM with M = 32 and the update, the update alone and
       neither), the requirements' accuracy case at 512 points with the
       update on and off, the midamble timing PPDUs, 1 to 4 streams at 512
       and 2048 points, the update written between and inside PPDUs, an
       abort while the reader catches up, the two-lane stall cases, the
       same stalls from data symbol 10 of 48 with M = 16 (update on and off,
       four streams and one), a stall that makes the reader hold, and the
       back-to-back runs of 4 and 50 PPDUs with M = 16
   * - ``robust``
     - lone STFs ahead of PPDUs, PPDUs cut at their last data symbol, the
       detector armed again at the end of an STF, answers at the exact
       header timeout, and one-cycle resets (below)
   * - ``catchup``
     - two PPDUs at 320 MHz whose LTF1 is complete in the buffer at the
       sync decision, two PPDUs at each bandwidth with the header answer
       held back until MLTF4 waits in the buffer, and one PPDU at each
       bandwidth with a decoder stall of 40, 26 or 11 us from data symbol 2
   * - ``corner_channel``
     - at 80 MHz, a null on pilot 107 under one stream and on pilot -17
       under two streams with a midamble and the update, two and four QPSK
       streams on correlated columns with and without a midamble, and four
       streams of 4096-QAM on a unitary channel with ``TRACK.MU`` written 0
       and 1
   * - ``dense_channel``
     - one BPSK symbol per PPDU through a new channel of equal Rayleigh taps
       at every delay up to the delay-spread limit, at CP 1/4 at 80 MHz
       (114 taps) and at CP 1/4 and 1/8 at 320 MHz (454 and 201 taps), 10 to
       30 dB, N samples of noise apart or each behind a lone STF
   * - ``long_channel``
     - one 16-QAM stream of four data symbols per PPDU through a new draw
       of a channel longer than the CP 1/16 limit: three Rayleigh paths of
       0.3, 1 and 0.3 of the power up to 112 samples at 80 MHz and 448 at
       320 MHz, and equal taps up to the CP 1/4 limit, at 35 dB and CP 1/4,
       and equal taps up to the CP 1/8 limit at 10 dB and CP 1/8

The ``robust`` cases stand for faults that the ports show on legal input.
Their tests are in ``dv/top/test_robust.mk``, and the testbench page gives
their checks.

.. list-table::
   :header-rows: 1

   * - Fault
     - Make target
     - What must hold
   * - a lone STF taken for a PPDU
     - ``test-top_lone_stf_160``
     - 24 lone STFs at 160 MHz and -28 to -16 dBFS, with noise of 0.5 LSB
       rms, each 2N to 3N samples ahead of a one-stream QPSK PPDU: every
       STF counted in ``CNT_FALSE_ALARM`` with no header request, no abort,
       and every PPDU received
   * - a PPDU whose last data symbol never arrives
     - ``test-top_cut_last_80``
     - three QPSK PPDUs of 3 data symbols at -22 dBFS whose transmitter
       stops at the first sample of data symbol 2: reason 5, ``CNT_SIG_LOSS``,
       ``ABORT``, an abort beat after the last beat of symbol 1 and no beat
       of symbol 2
   * - a PPDU whose only data symbol never arrives, where the last window
       that the loss check judges still holds a few MLTF4 samples
     - ``test-top_cut_single_80``
     - three QPSK PPDUs of 1 data symbol, CP 1/16, at -22 dBFS, with ``T0``
       at 8, 16 and 24 samples past the ingress's N/8 grid, whose
       transmitter stops at the first sample of the data symbol: reason 5,
       ``CNT_SIG_LOSS``, ``ABORT``, no beat of the symbol and no abort beat,
       because no beat of the PPDU has left
   * - arming near the end of an STF that the detector saw while disarmed
     - ``test-top_late_arm_80``
     - ``ENABLE`` cleared at STF sample 79 and set at one of 16 samples from
       400 to 600: each PPDU received or missed, never a bad header
   * - the header timeout at 0, 1, 2 and 20
     - ``test-top_hdr_exact_80``
     - an answer ``HDR_TIMEOUT + 1`` cycles after the request's last beat
       received, one a cycle later stale (reason 3, ``CNT_HDR_STALE``), and
       without an answer the report and the rearm the same number of
       cycles after ``HDR_TIMEOUT`` at every value
   * - assertions that compare across a one-cycle reset
     - ``test-top_reset_pulse_stf_80``, ``test-top_reset_pulse_hdr_80``,
       ``test-top_reset_pulse_data_80``
     - ``i_rst_n`` low for one cycle with ``PPDU_DONE`` pending and enabled,
       in the STF, the header or the DATA symbols of the next PPDU: no
       assertion fires, no transfer and no interrupt in the first cycle
       after the reset, an APB access set up in it has no wait state, a
       sample held in it is taken in the next, and the whole case is
       received again

Targets
-------

The requirement's three targets are measured at the top level by the target
monitor ``ane_tb_targets``, which the testbench enables with ``+TARGETS``.
From each PPDU's ``T0`` in ``ppdu.txt`` it places the last sample of MLTF4
(8.25 N samples after ``T0``) and the last sample of every data symbol, and
it notes the cycle in which each of them is accepted. The positions are
stretched by the PPDU's length in ``ppdu.txt``, which carries the sampling
offset. The monitor then measures two figures:

* the weight time, from the last MLTF4 sample to the rise of the MIMO-pass
  flag of the PPDU's weight bank. This flag (``wflag`` in ``ane_ofdmrx``) is
  the only probe inside the block, because no port shows the end of a weight
  pass. A flag belongs to the latest MLTF4, and its bank must be the low bit
  of the PPDU number that the header request carried.
* the latency of each data symbol, from its last sample to the accepted beat
  that has ``last_beat`` set on the symbol's last stream. The decoder is
  always ready in the tests that check it.

The limits are one data symbol period P for the weight time and 2P + 360
cycles for the latency. In cycles of the 360 MHz clock P is 2448, 2592 and
2880 at CP 1/16, 1/8 and 1/4, at every bandwidth. Both are checked at every
FFT size and CP. The monitor also counts the soft-bit beats of every data
symbol against n_ss times the beats per symbol, counts samples offered while
``o_s_tready`` is low, and checks that every sample of every pass was
accepted. Its options, which print a timing figure without checking it or
bound the wrong signs of each symbol, are on the testbench page. The
throughput runs print both figures and leave the timing verdict to the
tests below. Each run writes one line per received PPDU to
``targets.txt`` in its build folder: index, pass, bandwidth, CP, streams,
weight time and its limit, worst latency and its limit.

Timing figures
~~~~~~~~~~~~~~

Every figure is in clock cycles and was measured by the make target named.
The row of ``test-top_throughput_short`` comes from an earlier ``make test``
and was not rerun, so its weight time is one cycle shorter than the present
RTL gives, whose weight former forms the row-scale product over two stages.
The other rows come from runs of their targets on the present RTL. Within a test the
weight time was the same for every PPDU and CP, and the latency the same for
every data symbol, the last one included.

.. list-table::
   :header-rows: 1

   * - Make target
     - MHz
     - CP
     - Streams
     - Weight time
     - Limit
     - Worst latency
     - Limit
   * - ``test-top_targets_80``
     - 80
     - 1/16, 1/8, 1/4
     - 1
     - 625
     - 2448, 2592, 2880
     - 1036
     - 5256, 5544, 6120
   * - ``test-top_targets_160``
     - 160
     - 1/16, 1/8, 1/4
     - 1
     - 1126
     - 2448, 2592, 2880
     - 1777
     - 5256, 5544, 6120
   * - ``test-top_targets_4x4``
     - 160
     - 1/8
     - 4
     - 1126
     - 2592
     - 1780
     - 5544
   * - ``test-top_targets_320``
     - 320
     - 1/16, 1/8, 1/4
     - 1
     - 2119
     - 2448, 2592, 2880
     - 3250
     - 5256, 5544, 6120
   * - ``test-top_throughput_short``
     - 320
     - 1/16
     - 4
     - 2118
     - 2448
     - 3187
     - 5256
   * - ``test-top_two_lane_ready_320``
     - 320
     - 1/16
     - 4
     - 2119
     - 2448
     - 3253
     - 5256

Every figure meets its limit. The tightest is the 2048-point weight time at
CP 1/16, 329 cycles inside one symbol period. At every size the weight time
is, within 4 cycles, the sum of these steps:

* N/2 cycles for the FFT to put out the MLTF4 window once its last sample
  has gone in, while the flush pairs or the next window push it out, plus
  the FFT pipeline (26, 31 and 32 cycles at 512, 1024 and 2048 points),
* the read of the window's occupied tones as pairs (240, 480 and 960),
* 34 cycles from the estimator's last MLTF4 pair to its last record,
* 65 cycles of the MMSE lanes up to the pass flag.

At 2048 points that is 1024 + 32 + 960 + 34 + 65 = 2115 cycles. The latency
leaves 2006 cycles of margin at 2048 points and CP 1/16, and more at the
smaller sizes and longer CPs.

Holds and stalls
~~~~~~~~~~~~~~~~

The two-lane and catch-up tests of the testbench page hold the header
answer or the decoder, so the feeder falls behind and must catch up without
an overflow. Every row comes from a run of its target on the present RTL. A hold test
passes only if its weight time is above one symbol period, and a catch-up
stall test only if its worst latency is above 2P (5760 cycles at CP 1/4),
which shows that the hold took effect.

.. list-table::
   :header-rows: 1

   * - Make target
     - Weight time
     - Limit
     - Worst latency
     - Limit
     - Outcome
   * - ``test-top_hdr_hold_80``
     - 8939
     - 2880
     - 6813
     - 6120
     - received
   * - ``test-top_hdr_hold_160``
     - 4137
     - 2880
     - 2491
     - 6120
     - received
   * - ``test-top_hdr_hold_320``
     - 4447
     - 2880
     - 4749
     - 6120
     - received
   * - ``test-top_catchup_stall_80``
     - 625
     - 2880
     - 14,551
     - 6120
     - received
   * - ``test-top_catchup_stall_160``
     - 1126
     - 2880
     - 10,049
     - 6120
     - received
   * - ``test-top_catchup_stall_320``
     - 2119
     - 2880
     - 6964
     - 6120
     - received
   * - ``test-top_two_lane_stall_2us_320``
     - 2119
     - 2448
     - 4032 at DATA 1
     - 5256
     - received, 3253 from DATA 3 on
   * - ``test-top_two_lane_stall_5us_320``
     - 2119
     - 2448
     - 5004 at DATA 1
     - 5256
     - received, 3253 from DATA 6 on
   * - ``test-top_two_lane_stall_10us_320``
     - 2119
     - 2448
     - 6912 at DATA 12
     - 5256
     - received, 3253 from DATA 22 on
   * - ``test-top_two_lane_overflow_320``
     - 2119
     - 2448
     -
     - 5256
     - overflow (reason 4), one abort beat

The weight time of the two-lane stall tests is checked, and their latency
only printed. After a stall the backlog drains by about 400 cycles a symbol
(6912, 6385, 6052, 5654 and so on down to 3253 in the 10 us case). The
longest stall from DATA 12 that is still received lies between the 10 us
and 30 us of these tests, and no make target narrows it.

Sustained throughput
~~~~~~~~~~~~~~~~~~~~

The throughput cases play one PPDU of 4x4 4096-QAM at 320 MHz and CP 1/16
back to back. The case has no gap after the PPDU, so the 8 us tail and the
next copy's 8 us lead make the 16 us gap of the requirement. The decoder is
always ready.

.. list-table::
   :header-rows: 1

   * - Make target
     - PPDUs x symbols
     - Cycles
     - Wall time
     - Cycles per second
     - Samples dropped
     - Soft bits
     - Result
   * - ``test-top_throughput_short``
     - 5 x 60
     - 873,053
     - 265 s
     - 3,297
     - 0
     - all delivered
     - passes, no sure soft bit of the wrong sign (bound 20,830)
   * - ``test-top_throughput``
     - 50 x 200
     - 25,862,813
     - 1,419 s
     - 18,221
     - 0
     - all delivered
     - passes, no sure soft bit of the wrong sign (bound 677,300)

Both runs meet the throughput target. No sample met ``o_s_tready`` low, and
every data symbol of every PPDU delivered all its beats. Both ran in the
``make test`` of the integrated design, and in each the weight time
(2118 cycles) and the worst latency (3187 cycles) were the same on every
PPDU. The tap EVM of the full run is -24.38 dB against the model's
-24.42 dB, and that of the short run -25.84 dB against -25.85 dB. Of the
sure soft bits, 150,200 of 677 million in the full run and 2,600 of
20.8 million in the short run came out as 0 from the design, which the sign
check does not count.

The simulator's speed, from the testbench's speed line, depends mostly on
the load. In the ``make test`` of the integrated design, which shared the
8-core machine with other jobs, the top-level tests ran at 750 to 4,600
cycles per second, the two drift tests with one BPSK stream at 14,600 and
16,800, and the full throughput run at 18,221, which took 24 minutes. The
68 other top-level tests simulate 9.2 million cycles, which took 4,080 s of
simulation in all. The full run's stimulus is kept under the build folder
until the model or the case changes (testbench page), so a rerun starts the
simulation at once.

Channel update
~~~~~~~~~~~~~~

The tests of ``dv/top/test_track.mk`` (testbench page) run the decision-
directed update at the top level against the model running the same
update. The figures below come from single runs of each make target on
the branch that joins the updater, the refresh loop and the ``TRACK``
register, with ``JOBS=2`` on the shared machine. The update adds no cycle
to the weight time and lengthens the steady latency by 103 cycles at 512
points and 195 cycles at 2048 points, against the update off.

.. list-table::
   :header-rows: 1

   * - Make target
     - Weight time
     - Steady latency
     - Limit
     - ``CNT_TRACK_SKIP`` (model, bound)
     - ``CNT_TRACK_HOLD``
     - Result
   * - ``test-top_track_targets_80``
     - 625, midambles 625
     - 1070 to 1073
     - 5256, 5544, 6120
     - 0 (0, 0)
     - 0
     - pass
   * - ``test-top_track_targets_320``
     - 2119, midambles 2119
     - 3379 to 3382
     - 5256, 5544, 6120
     - 0 (0, 0)
     - 0
     - pass
   * - ``test-top_track_streams_80``
     -
     -
     -
     - 0 (0, 0)
     - 0
     - pass
   * - ``test-top_track_streams_320``
     -
     -
     -
     - 0 (0, 0)
     - 0
     - pass
   * - ``test-top_track_toggle_80``
     -
     -
     -
     - 238, 0, 175, 0 per PPDU (the same; 28, 0, 42, 0)
     - 0
     - pass
   * - ``test-top_track_abort_80``
     -
     -
     -
     - 116 (not compared)
     - 918
     - pass, A's report 65 cycles after its last DATA tone on the tap, B
       received
   * - ``test-top_track_train_wait_80``
     -
     -
     -
     - 3066 (3066, 119)
     - 306
     - pass, B's LTF1 held 348 cycles by the tones of A's last data
       symbol, no unskipped refresh record in flight
   * - ``test-top_track_hold_80``
     -
     - 1078
     -
     - 60 (60, 0)
     - 612
     - pass
   * - ``test-top_track_stall_2us_320``
     -
     - 3382
     -
     - 4047 (4025, 596)
     - 624
     - pass
   * - ``test-top_track_stall_5us_320``
     -
     - 3382
     -
     - 4047 (4025, 596)
     - 1720
     - pass
   * - ``test-top_track_stall_10us_320``
     -
     - 3382
     -
     - 4047 (4025, 596)
     - 2310
     - pass
   * - ``test-top_track_stall_mid_10us_1ss_320``
     - 2119, midambles 4139 and 2119
     - 3379
     -
     - 1673 (1588, 5676)
     - 2332
     - pass
   * - ``test-top_track_accuracy_320``
     -
     -
     -
     - 23,171 (22,950, 3321)
     - 0
     - pass
   * - ``test-top_track_doppler_320``
     -
     -
     -
     - 27,651 (27,390, 4345)
     - 0
     - pass
   * - ``test-top_track_static_80``
     -
     -
     -
     - on: 1767 (1736, 173)
     - 0
     - pass
   * - ``test-top_track_benefit_320``
     -
     -
     -
     - 185 (155, 33), 0 (0, 1), 0
     - 0
     - pass, both benefit targets met (accuracy page)
   * - ``test-top_track_throughput_320``
     - 2119, midambles 2119
     - 3382
     - 5256
     - 124,488 (123,656, 24,960)
     - 0
     - pass, 4 x 200 symbols, 2,622,566 cycles, no sample dropped, every
       soft bit delivered, 492 sure soft bits of the wrong sign (bound
       54,428)
   * - ``test-top_track_throughput``
     - 2119, midambles 2119
     - 3382
     - 5256
     - 1,093,500 (1,086,100, 237,950)
     - 0
     - pass, 50 x 200 symbols, 32,775,014 cycles in 1,759 s on two
       threads, no sample dropped, every soft bit delivered, 5450 sure soft
       bits of the wrong sign (bound 679,350), tap EVM -24.23 dB against
       the model's -24.29

The design's skip count lies within 31 tones of the model's in every run
but the 4096-QAM runs of 200 symbols (221 and 261, 832 over the four PPDUs
of ``test-top_track_throughput_320`` and 7400 over the fifty of
``test-top_track_throughput``), inside the bound of tones near the gate.
The closest to its bound is the benefit test's run with midambles, 30
tones against 33. With the update on, a stall costs more symbols to catch up, because a data symbol is read in about
2260 cycles of its 2448 (2049 slots and the hold at the upper pilots)
instead of about 2050. The latency falls by 188 cycles a symbol after a
stall at 2048 points, against about 400 with the update off.

.. list-table::
   :header-rows: 1

   * - Make target
     - Worst latency
     - Back to the steady latency
     - Outcome
   * - ``test-top_track_stall_2us_320``
     - 4142 at DATA 1
     - at DATA 6, 5 symbols (12,240 cycles) later
     - received
   * - ``test-top_track_stall_5us_320``
     - 5114 at DATA 1
     - at DATA 11, 10 symbols (24,480 cycles) later
     - received
   * - ``test-top_track_stall_10us_320``
     - 7022 at DATA 12
     - not by DATA 23, the last, which left at 4954
     - received
   * - ``test-top_track_hold_80``
     - 6647 at DATA 4
     - at DATA 8, 4 symbols (9792 cycles) later
     - received

Stalls with midambles
~~~~~~~~~~~~~~~~~~~~~

The tones of a data symbol that makes no update still pass through the
updater, so a MID read that the reader reaches while it catches up waits
for the refresh-busy flag (known issues page). The
``test-top_track_stall_mid_*`` targets measure what this costs. They hold
the decoder for 2, 4.7 or 10 us from data symbol 10 of a 48-symbol PPDU at
2048 points and CP 1/16 with a midamble every 16 symbols, so the backlog
reaches the midamble after symbol 15. Four streams of 4096-QAM carry four MID
symbols a midamble, and one stream carries one. Each case also runs with
the update off. The training-start monitor checks every training read start
and prints how long each MID read was held after it could have started
(testbench page).

Only ``test-top_track_stall_mid_10us_1ss_320`` is in ``make test`` (156,719
cycles, 22 s on one core of the loaded machine). It is not in the coverage
set and was not run under coverage. The other six targets run by name.
Every row below comes from one run of its target on the RTL of commit
``5a314ae``, and every run received its PPDU with no overflow, no sure soft
bit of the wrong sign and every soft bit delivered.

.. list-table::
   :header-rows: 1

   * - Make target
     - Worst latency
     - Back to the steady latency
     - First MID read held
     - Weight time of midamble 1
   * - ``test-top_track_stall_mid_2us_320``
     - 4142 at DATA 10
     - at DATA 15, before the midamble
     - 0
     - 2119
   * - ``test-top_track_stall_mid_5us_320``
     - 5114 at DATA 10
     - at DATA 16, 6 symbols (14,688 cycles) later
     - 312
     - 2119
   * - ``test-top_track_stall_mid_5us_off_320``
     - 5004 at DATA 10
     - at DATA 15, 5 symbols (12,240 cycles) later
     - 0
     - 2119
   * - ``test-top_track_stall_mid_10us_320``
     - 7022 at DATA 10
     - at DATA 16, 6 symbols (14,688 cycles) later
     - 348
     - 2119
   * - ``test-top_track_stall_mid_10us_off_320``
     - 6912 at DATA 10
     - at DATA 16, 6 symbols (14,688 cycles) later
     - 0
     - 2119
   * - ``test-top_track_stall_mid_10us_1ss_320``
     - 6819 at DATA 10
     - at DATA 24, 14 symbols (34,272 cycles) later
     - 348
     - 4139
   * - ``test-top_track_stall_mid_10us_1ss_off_320``
     - 6697 at DATA 10
     - at DATA 17, 7 symbols (17,136 cycles) later
     - 0
     - 2682

With four streams the wait costs nothing that the tests can see. The four
MID symbols take 11,520 cycles of air and about 2,000 cycles to read, so
the reader has caught up before the midamble's weights are due, and the
midamble weight time is 2119 cycles with the update on and off. Without
midambles the same 4.7 us stall from data symbol 1 takes 10 symbols to
catch up (``test-top_track_stall_5us_320``). Only the first MID read of the
midamble after the stall waits, and the second midamble of each run starts
at once.

With one stream a midamble is one MID symbol of 2880 cycles, which no
longer absorbs a 10 us backlog. The wait of 348 cycles then adds directly
to the backlog. The rest of the difference against the update off comes
from the slower data reads (the backlog falls by 188 cycles a symbol with
the update on and by about 400 with it off). At DATA 15 the latency stood
2500 cycles above its steady value with the update on and 1393 with it off,
so the reader met the midamble 1107 cycles further behind. With the wait of
348 cycles that makes up the 1457 cycles between midamble 1's weight times,
4139 cycles after its last sample against 2682 with the update off. The
reader is back to the steady latency 14 symbols after the stall instead of
7. As in ``test-top_mid_stall_80``, the midamble weight time under a stall
is printed and not checked (known issues page), so 4139 cycles against one
symbol period (2448) does not fail the test.

Channel corners
~~~~~~~~~~~~~~~

The tests of ``dv/top/test_channel_corner.mk`` (testbench page) play legal
PPDUs on channels that the Rayleigh cases rarely draw. Each must be
received with every soft bit compared with the model.

.. list-table::
   :header-rows: 1

   * - Fault
     - Make targets
     - Expected
   * - a zero channel estimate on a pilot of the header pass, or of the
       MIMO, midamble and refresh passes
     - ``test-top_null_pilot_80``, ``test-top_null_pilot_hdr_80``,
       ``test-top_null_pilot_mimo_80``
     - reason 0, the header right, the tap EVM within 0.5 dB of the model
   * - a Hadamard-coded MLTF or MID symbol that cancels on correlated
       columns taken for a lost signal at ``LOSS_SHIFT`` 3
     - ``test-top_correlated_2ss_80``, ``test-top_correlated_mid_2ss_80``,
       ``test-top_correlated_mid_4ss_80``
     - reason 0, no ``CNT_SIG_LOSS``, every data symbol delivered
   * - the channel update at the smallest ``MU`` that ``TRACK`` stores
     - ``test-top_track_mu0_80``, ``test-top_track_mu1_80``
     - ``TRACK`` reads back ``MU`` 2, no sure soft bit of the wrong sign,
       and the tap EVM at most 0.5 dB further above the update-off run's
       than the model's

Dense channels
~~~~~~~~~~~~~~

The tests of ``dv/top/test_dense.mk`` (testbench page) send PPDUs through
channels of equal paths at every delay up to the delay-spread limit of the
operating limits, where the peak of the timing metric holds only a small
share of the energy. Every PPDU must be confirmed and received, with the
header right and every soft bit compared with the model. The report's
``T0`` and CFO are compared within the tolerances that ``t0_spread`` gives
(section Reference model), and its SNR is printed, because on these
channels the design's ``T0`` can sit on another path than the model's.

.. list-table::
   :header-rows: 1

   * - Fault
     - Make target
     - Expected
   * - an LTF on 114 equal paths taken for a false alarm at 80 MHz, CP 1/4
     - ``test-top_dense_80``
     - 24 PPDUs, 12 at 10 dB, 6 at 20 dB and 6 at 30 dB: 24 reports of
       reason 0, ``CNT_PPDU_OK`` 24, the tap EVM within 0.5 dB of the model
   * - the same on 454 and 201 equal paths at 320 MHz, CP 1/4 and 1/8
     - ``test-top_dense_320``
     - 16 PPDUs, the two CPs in turn at 20 and 30 dB: every one received
   * - a lone STF taken for a PPDU, or a PPDU on 114 equal paths taken for
       a false alarm, when both come in turn
     - ``test-top_dense_lone_80``
     - 16 lone STFs at -28 to -16 dBFS, drawn as in
       ``test-top_lone_stf_160`` at 80 MHz, each 2N to 3N samples ahead of
       a PPDU at CP 1/4 on 114 equal paths at 20 or 30 dB:
       ``CNT_FALSE_ALARM`` 16, 16 header requests and every PPDU received

Long channels
~~~~~~~~~~~~~

The tests of ``dv/top/test_long.mk`` (testbench page) hold the FFT window
against the true first path on channels longer than the CP 1/16
delay-spread limit. At 35 dB the tap EVM is bounded by the
ideal-timing model plus 1 dB, and at 10 dB the report's ``T0`` by the
window budget of the accuracy page. Every PPDU must be received, with the
header right and every soft bit compared with the model. The report's
``T0`` and CFO are compared within the tolerances of ``t0_spread``, the
channel's longest delay.

.. list-table::
   :header-rows: 1

   * - Fault
     - Make target
     - Expected
   * - ``T0`` on the strongest path of three, with the early path's next
       symbol in every window, at 80 and 320 MHz, CP 1/4
     - ``test-top_long_three_80``, ``test-top_long_three_320``
     - 16 and 12 PPDUs at 35 dB: every one received, the tap EVM within
       1 dB of the ideal-timing model
   * - ``T0`` on any path or sidelobe of equal taps up to the CP 1/4 limit
     - ``test-top_long_equal_80``, ``test-top_long_equal_320``
     - 16 PPDUs on 114 taps and 12 on 454 taps at 35 dB, bounded the same
       way
   * - ``T0`` outside the window budget on equal taps up to the CP 1/8
       limit
     - ``test-top_long_cp8_80``, ``test-top_long_cp8_320``
     - 24 PPDUs on 51 taps and 16 on 201 taps at 10 dB: every one received,
       the report's ``T0`` 0 to 2 samples (80 MHz) and 0 to 8 samples
       (320 MHz) after the true first path

Model choices
-------------

Where the specification leaves a detail open, the model makes these choices.
The packet detector and fine timing run with the reset values of
``DET_THRESH``, ``DET_PLATEAU`` and ``FT_WINDOW``. The timing metric takes
exact magnitudes of the correlations where the design has a CORDIC, and the
integer steps of the ``T0`` rule (the bit length of ``m[p]``, the scaled
metric ``u``) act on the metric rounded down. The reference is the quadrant
of each LTF sample turned by the coarse CFO in double precision, not through
the 8-bit phase table of the unit page. The reported RSSI is measured over the STF. The ramp coherence
divides the winning LTF1 correlation by the energy of LTF1 on the occupied
tones at the winning shift, and the smoothing threshold is the register's
reset value (13107). The SNR report is the linear mean of the per-tone MMSE
SINR over data tones. The report's CFO is the offset itself (positive for a
carrier above nominal), not its negation.

The signal-loss check follows the specification (PPDU cut short) on the
ingress's grid of N/8-sample sub-blocks, counted from the first sample of
the stream. The model does not know the cycle in which a commit changes the
carrier after reset, so a case whose first carrier differs from the reset
value counts the grid from the same first sample. The limit is the window
that ends last by the last sample of the second LTF peak's correlation
(``T0 + N + 255``), shifted right by ``LOSS_SHIFT``, and the first window
judged is the first one that ends after the fine-timing verdict, taken
``W - 1`` labels later. Which of these windows the design takes can differ
by a sub-block, and every one of them lies in the preamble or the HDR.

Ideal-timing model
------------------

``rx.receive_ideal`` runs one received PPDU again with ``T0`` at the true
first path, which is the first sample of the first LTF copy on the earliest
tap, moved by the sampling offset and rounded (the ``t0`` of ``ppdu.txt``).
It keeps the acquired CFO and header fields, so only the window placement
differs from the model. The stimulus writes its EVM as ``evm_ideal_db``. The
accuracy target's 0.5 dB refers to this model (accuracy page), so a timing
rule that degrades the design and the model alike still fails the test.

Model self-test
---------------

``make test-model`` runs ``dv/unit/model/selftest.py``. It checks the
sequences against the examples of the air interface page, the header round
trip through CRC and coding, zero bit errors in a noiseless loopback at every
modulation and bandwidth, and an EVM near -40 dB at 40 dB SNR in genie mode.

Unit tests
----------

Each unit page describes its own testbench. The two-lane training path
changed the scope of seven of them, and each passed in the ``make test`` of
the integrated design that also gives the timing figures below.

.. list-table::
   :header-rows: 1

   * - Make target
     - Scope after the two-lane change
     - Result
   * - ``test-ingress``
     - both samples of every pair read against the stimulus, pair reads
       granted in every cycle while the input writes, at every size
     - pass, four runs of 34,963 to 37,027 checks
   * - ``test-feeder``
     - pairs against the derotated NumPy window, no read before its second
       sample is written, flush or push-out by the next window, and the
       bank credit (no window less than 30 cycles after its bank's release),
       MID windows in two midamble cases, and the descriptor handshake
       assertions, shown to fire by two runs whose source breaks them
     - pass, 9 cases, 139,506 checks
   * - ``test-fft``
     - the radix-2 split and the two cores: bins 2k and 2k+1 within 6 LSB,
       pairs in bit-reversed order, N/2 cycles per symbol, dummy windows
       dropped, at every size with and without idle input
     - pass, 9 cases, 43,044 checks
   * - ``test-symbuf``
     - even and odd halves, training symbols read as ascending pairs and
       bank release pulses, on 13 PPDUs at every size with integer CFO
       shifts of -16, 0 and +16 bins, 3 of them aborted; two wraps of the
       8-bit PPDU number while the even PPDUs are lost, entries freed after
       each PPDU; 13 midamble PPDUs (one, two and four MID symbols, M of 16,
       32 and 64, the read gate of the first data symbol after each
       midamble, stale counts, an abort inside a midamble), all with the
       channel update off
     - pass, 5,502,045 checks over 541,614 reads
   * - ``test-symbuf``, second testbench
     - the reader's channel update rules against a stub refresh loop of
       fixed latency: data pass with pilots, parity slots and their bubbles,
       the hold tone by tone (steady flow, back to back after a stall, a
       loop longer than a read, midambles with and without records), the
       hold counter, the training start after an abort with refresh tones
       in flight, and the update switched off between PPDUs, at every size
     - pass, 807,410 checks over 108,792 reads
   * - ``test-chest``
     - two tones per cycle against the NumPy model on every occupied tone,
       band edges and pairs around DC included, with two added 2048-point
       cases; aborts just after LTF2, during the noise pass, during MLTF1
       and during a midamble, each with the next LTF1 at the earliest edge
       allowed; midamble passes of one, two and four MID symbols, one at the
       length limit at 2048 points
     - pass, 977,004 checks
   * - ``test-mmse``
     - two lanes with the weight store and the SINR report, a zero and a
       one-LSB channel tone in every pass of three PPDUs (MMSE page)
     - pass, 328,964 checks
   * - ``test-sequencer``
     - a header verdict held back past the overflow of the MLTF4 window,
       a PPDU held at the header gate while a newer one, found with the
       detector forced past its arm input, waits for its entry, MLTF4
       offered and not taken across the verdict, refused carrier commits,
       and midamble descriptors, positions and last samples against the
       model for one to four streams and M of 16, 32 and 64, with the length
       limit and one symbol past it at each CP, signal-loss windows at both
       edges of the N/4 training allowance, and the lost data symbol after
       a midamble at CP 1/16 (control page)
     - pass, 21,634 checks, 95 PPDUs
   * - ``test-hstore``
     - writes of a MIMO pass and a midamble pass over every occupied tone at
       512 and 2048 points, read back against the test's own record
     - pass, 25,182 checks

Sync and fine timing
~~~~~~~~~~~~~~~~~~~~

The sync unit page gives the cases of ``tb_ane_sync`` and its checks. The
targets below run it and the fine-timing testbench, and the times are those
of single runs on the shared machine.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it runs
     - Result
   * - ``test-sync``
     - both units from the live samples on seeds 1, 2 and 3, the golden
       detection, verdict, ``T0`` and CFO of every case, then seed 3 again
       with each unit started from a random state
     - pass, 34 cases and 457 checks a seed, about 97 s
   * - ``test-sync_earliest``
     - seed 1 on the 26 cases before three80, with ``T0`` also within
       ``N/64`` of the true first path on every PPDU case but the four on
       equal taps
     - pass, 348 checks, about 19 s
   * - ``test-sync_long``
     - seed 1 on the three-path cases and on equal taps at the CP 1/8 and
       CP 1/4 limits, with ``T0`` against the window budget
     - fails 4 of 128 checks, about 6 s, a listed known issue
   * - ``test-sync_collide``
     - seed 1 with a register-file model that returns an unknown word when a
       read meets a write of its address, and in every cycle after the one
       that follows a read
     - pass, 34 cases, 457 checks, about 6 s
   * - ``test-fine_timing``
     - ``ane_fine_timing`` on played metrics (below), seeds 1, 2 and 3
     - pass, 143 cases and 1,437 to 1,445 checks a seed, about 17 s
   * - ``test-fine_timing_late``
     - records and energy spans inside the search window (below)
     - pass, 12 cases, 128 checks, about 1 s

``make test-sync_long`` holds the design's ``T0`` to the window budget of
the accuracy page on eight PPDUs with four antennas at 35 dB and no CFO:
the accuracy page's three paths at 80 and 320 MHz, and equal Rayleigh taps
at the CP 1/8 and CP 1/4 delay-spread limits at every bandwidth. ``T0``
may lie no earlier than the last path less the delay-spread limit of the
case's CP, and no later than the first path plus ``N/64`` less the worst
drift. ``T0`` must also be within 2 samples of the golden ``T0``, as in
``test-sync``. The design gives the golden ``T0`` on every case, and the
golden ``T0`` itself lies past the budget on four of them, 4 to 9 samples
after the first path where the budget ends 1 to 5 samples after it (sync
unit page). Without drift these ``T0`` keep every path inside the window,
and the worst drift of the longest PPDU would move a few taps of 1/W of the
power out. The test fails on these errors of the rule itself, which the
specification lists (symbol timing).

``make test-fine_timing`` runs ``ane_fine_timing`` with a testbench
stand-in for ``ane_fine_metric`` that plays both metrics of both hypotheses
label by label, so the search sees exactly the values that ``gen.py`` gives
the model's peak choice, confirmation and ``T0`` rule
(``rx.earliest_path`` with the case's active antenna count). Each case also
gives the detector's ``P``, which the testbench drives on ``i_det_power``
with the detection and replaces by random bits in every other cycle. The
second detection, which arrives while the search is busy and must be
ignored, carries the largest ``P``, so a search that took it would fail the
plain case.

The confirmation cases put a record of either hypothesis on the label
p + N, and place the second peak exactly on the ratio bounds of 1/2 and 2
and one step outside them (ratio_low_in and ratio_low_out,
ratio_low_odd_in and ratio_low_odd_out with an odd ``m[p]`` for the
rounding of ``m[p] / 2``, ratio_high_in and ratio_high_out). The level
cases put the peak exactly on the level test, one below it (metric_below),
and ``P`` one above it (power_above), at 80 MHz with four antennas and
``sh`` 0 and with three and ``sh`` 1, at 160 MHz with two and ``sh`` 0,
and at 320 MHz with one and ``sh`` 0 and with four and ``sh`` 1, the last
at ``P = 2^32``, the largest that the detector gives. The floor cases put
``q[p]`` exactly on ``2F`` with the largest floor sum that gives this
``F``, then add one to that sum (sum_above) or take one off ``m[p]``
(metric_below). They run at 80 MHz with four antennas and ``sh`` 0, at
160 MHz with two and ``sh`` 2, and at 320 MHz with one and ``sh`` 0 and
with four and ``sh`` 1. Where ``sh`` is above 0 the floor labels carry
random bits below the scale. Two flat metrics, every label within 2 % of
one value as a continuous tone gives, pass the ratio band and the level
test and must end as false alarms (flat80_a4 and flat320_a2). Noise alone
on four antennas, drawn until the ratio band alone would confirm it, is
played with ``P`` of the same noise (noise_only) and with ``P`` of an STF
20 dB above it (noise_after_stf). Against the noise's own ``P`` the
largest metric of the noise passes the level and floor tests, so the model
confirms noise_only on every seed, and it takes noise_after_stf for a
false alarm. One case leaves the window empty and one restarts it at the
run end.

The cases on the ``T0`` rule are each built for one ``T0``, and ``gen.py``
stops if the model gives another. A peak on a sidelobe of the primary
reference ahead of the paths gives ``T0`` exactly N/16 after it, whether
the paths start there or 8 labels later (sidelobe_ahead at 80 and
320 MHz). A path ``W - 1`` labels before the peak is held by the earliest
start, and one ``W`` before is not (path_w_minus_1_before and
path_w_before). The choice
cases put an early path exactly on the share of the choice and one step
short of it, at 80 MHz with either the clip of the peak or twice the floor
as the clip, at 160 MHz and at 320 MHz, and an early path of 1/23 of the
later energy is kept at 80 and 160 MHz and not at 320 MHz
(choice_between). Further cases make either metric the lesser one on a
sidelobe, on an early path and at the peak, take the clip from the lesser
metric's floor where the primary's ``F`` would hide the early path,
saturate labels past 16 bits, shift a 19-bit peak by 3, and play early
paths in the second metric of either hypothesis near the wrap. The gate
cases put a lone label, and a pair of labels ``M/2 - 1`` apart, exactly on
``32 G = D(A) M Fm`` and one metric step below it, at every bandwidth on
four antennas and at 80 and 320 MHz on one, two and three (masks 0x4, 0x9
and 0x7). At every bandwidth a label below the gate on the first and on
the last label of the span is kept by a path just inside the run's reach
and dropped with that path one label further out. In the gate cases the
floor labels of the primary metric are half as large again as those of the
second, so a gate or a clip on ``F`` instead of ``Fm`` gives another
``T0``. We played the
cases of seed 1 through the model with the rule changed: a share one
larger or one smaller for any antenna count, the four-antenna share for
every count, the shares in reverse order, no gating, and 15/16 or 31/32 at
every bandwidth each change the verdict or ``T0`` of 3 to 28 cases.

Fifteen random cases draw metrics near the CFO wrap at all three sizes,
some with an earlier peak whose p + N falls inside the window. Their ``P``
lies below the level of their peak, or above it for about 15 % of them,
and about one in seven has its second peak outside the ratio band (0.3 to
0.49 or 2.05 to 2.6 of the first). The testbench checks the cycle of every
confirmed verdict exactly, 40 cycles after the metric of the rule's last
label or 32 cycles after the metric of the first label past the window if
that comes later, and the RSSI latch one cycle after the decision. Every
verdict must come at most 40 cycles after the metric of the last label
that any verdict can need, so a search that misses its confirmation fails
on the testbench's cycle count rather than by running on. The search as it
was before its confirmation label was fixed gives no verdict in the two
cases where only the other hypothesis sets a record on p + N, and the
design without the floor test confirms both flat metrics and the sum_above
and metric_below cases of every setup.
``make test-fine_timing_late`` plays a new record inside the window after
an earlier choice's label p + N, windows that end before, on and after
p + N and after that choice's energy span, and records just before, on and
after the span's last label. The search must take the later record, as the
model does.

The study targets run the golden model alone and are reports, not tests.
``make study-sync_t0`` plays the whole top-level model, from the detector
on, on sparse and dense channels up to the CP 1/4 limit at every
bandwidth, with 1, 2 and 4 active antennas at 10 and 35 dB, and reports
``T0`` against the true first path with the leak of its error. It takes
about a minute on two cores, and the specification (symbol timing) and the
accuracy page (FFT window placement) give its figures.
``make study-sync_confirm`` reports how the confirmation judges PPDUs at
the delay-spread limits, lone STFs, noise and tones (specification,
symbol timing), and ``make study-sync`` runs the energy rule alone on
random channels (sync unit page).

Unknown values in compares
~~~~~~~~~~~~~~~~~~~~~~~~~~

The simulator runs the unit tests in four states. A compare with ``==`` or
``!=`` is unknown when either side holds an unknown bit, and an ``if`` on an
unknown condition takes its else branch. A check written as
``if (got != expected)`` therefore never fires when ``got`` is unknown. A cast
to ``int``, ``longint`` or ``real`` turns unknown bits into zeros, which can
then match an expected zero.

We read every unit testbench for compares of the design's outputs that pass
on an unknown value. Where the compare is on the output itself it now uses
``!==`` or ``===``. Where it is on an integer or real computed from the
output, an explicit ``$isunknown`` check was added in front of it. A pulse
whose count is checked (a verdict, an overflow, an abort or a stale header
response, for example) now counts when it is unknown, so that its count
check fails. Compares of testbench values were left as they were. The table
counts one change for each output field whose compare was changed or
guarded.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Make targets
     - Compares changed
   * - ``tb_ane_chest``
     - ``test-chest``
     - 17
   * - ``tb_ane_fifo``
     - ``test-common_fifo``
     - 2
   * - ``tb_ane_math``
     - ``test-common_math``
     - 9
   * - ``tb_ane_ram``
     - ``test-common_ram``
     - 0, the read words were already compared with ``!==``
   * - ``tb_ane_csr``
     - ``test-csr``
     - 0, every compare goes through a check task with a two-state ``bit``
       argument, which turns an unknown result into a failure
   * - ``tb_ane_demapper``
     - ``test-demapper``
     - 7
   * - ``tb_ane_detector``
     - ``test-detector``
     - 11
   * - ``tb_ane_feeder``
     - ``test-feeder``
     - 14
   * - ``tb_ane_fft``
     - ``test-fft``
     - 5
   * - ``tb_ane_fine_timing`` and its metric stand-in
     - ``test-fine_timing``, ``test-fine_timing_late``
     - 5, none of them in the stand-in
   * - ``tb_ane_llr_framer``
     - ``test-framer``
     - 3
   * - ``tb_ane_hstore``
     - ``test-hstore``
     - 0, its valid bits and H words were already compared with ``!==``
   * - ``tb_ane_ingress``
     - ``test-ingress``
     - 8
   * - ``tb_ane_herm_inv``
     - ``test-inverter``
     - 8
   * - ``tb_ane_mmse``
     - ``test-mmse``
     - 21
   * - ``tb_ane_sequencer``
     - ``test-sequencer``
     - 22
   * - ``tb_ane_symbuf``
     - ``test-symbuf``
     - 15
   * - ``tb_ane_sync``
     - ``test-sync``, ``test-sync_earliest``, ``test-sync_collide``
     - 9
   * - ``tb_ane_pilot_track``
     - ``test-tracker``
     - 10

That makes 166 changes in 16 of the 19 testbenches. ``test-model`` runs
Python only and has no testbench. Every make target in the table that
belongs to a changed testbench passed after the change, so no unknown value
reached a changed compare in those runs. The sequencer testbench counts its
new check of each descriptor taken and of each abort, so it now reports
17,037 checks on the same 49 PPDUs.

To see the new checks fire, we forced one output to an unknown value for a
few cycles in copies of four testbenches, outside the project: the header
data of the framer, the saturation valid of the demapper, the level of the
smallest FIFO and the fine-timing busy flag during a search. Each testbench
as it was before the change passed with the forced value, and each changed
one failed.

Two limits remain. Valid signals that select the cycles to check were not
changed, so an unknown valid is taken as no beat. That fails only where the
testbench counts the beats or expects one in that cycle. Also, the units
that a test starts from a random state through ``SIM_RANDOM_STATE`` run in
two states, so they never put out an unknown value in that test. These are
``ane_fifo``, ``ane_recip``, ``ane_cordic_vec``, ``ane_cordic_rot``,
``ane_feeder``, ``ane_fft``, ``ane_ingress`` and ``ane_ingress_power``, and
``ane_pkt_det`` and ``ane_fine_timing`` in the last two runs of
``test-sync``.

Formal proofs
-------------

``make formal`` runs eight SymbiYosys proofs over the LLR framer, the symbol
buffer, the weight ping-pong and the sequencer, and prints one verdict line
per property. ``make formal-framer``, ``formal-symbuf``, ``formal-wstore`` and
``formal-sequencer`` run one unit. A proof passes only when SymbiYosys
reports PASS, so a failed, undecided or broken run fails the target.

Each proof is a harness in ``dv/formal/`` that instantiates the unit, drives
its inputs freely within the rules of the interface page and the unit page,
and checks the properties with immediate assertions against a small
reference model of its own (tone plan, bank order, context table, event
queue). The same harness holds the invariants that tie the unit's state to
that reference state, which makes the proofs inductive. These invariants are
proved along with the properties. Every proof is unbounded: k-induction with
the smtbmc engine, at the depth given in its ``.sby`` file. The harness reads
the RTL with ``SYNTHESIS`` defined, so the simulation-only assertion sections
stay out.

We reduce sizes where a unit allows it and replace what a property does not
depend on by a free stand-in (``dv/formal/stubs/``):

* The RAM wrapper ``ane_ram_sp`` keeps no words. A read returns the address
  it read and the low four bits of the last word written. The symbol buffer
  proof puts the symbol number and the half there, so it sees which bin,
  half and symbol each tone came from.
* The framer's stream and header FIFOs are free: any head, valid, ready and
  level in every cycle. Two rules of the real FIFOs are assumed: no beat of
  a PPDU follows that PPDU's TLAST, and a live PPDU open on the port has its
  beats ahead of the next PPDU's. The order through a FIFO itself rests on
  ``ane_fifo`` and its unit test, and it is not proved here.

.. list-table::
   :header-rows: 1
   :widths: 22 30 26 10 12

   * - Property
     - Unit and size
     - Inputs assumed
     - Depth
     - Time
   * - ``framer.order``: each stream's soft bits leave in order, none lost
       or duplicated
     - ``ane_llr_packer`` alone, symbols up to 6000 soft bits (the 80 MHz
       symbol at 12 bits is 5568); then the output side of
       ``ane_llr_framer`` with free FIFOs: every live head that leaves a
       FIFO goes onto the port in that cycle, once, and nothing else does
       but an abort beat
     - 1 to 12 bits a tone, symbols of two tones or more, cut short at
       will; each soft bit carries its position, so a lost, repeated or
       misplaced bit shows as a wrong slot value
     - 3, 3
     - 184 s, 22 s
   * - ``framer.abort``: at most one abort beat per PPDU
     - ``ane_llr_framer``, free FIFOs
     - context entries in turn, aborted bit sticky, entry freed two cycles
       after the framer's done
     - 3
     - 22 s
   * - ``framer.hold``: TVALID, TDATA, TKEEP, TUSER and TLAST hold while
       TREADY is low
     - ``ane_llr_framer``, both ports
     - free TREADY
     - 3
     - 22 s
   * - ``framer.done``: a PPDU is done once, after its TLAST is accepted
       or, if aborted, with nothing of it on the port or open
     - ``ane_llr_framer``, free FIFOs
     - as ``framer.abort``
     - 3
     - 22 s
   * - ``symbuf.order``: every tone of every symbol is read once and in
       order (training symbols as ascending pairs), from its own bin, half
       and symbol
     - ``ane_symbuf`` at 512 points (80 MHz), RAM stand-in
     - free FFT writer within the credit rule below, context, CFO verdicts
       (one per PPDU, after its LTF1 read), weight flags and pause
     - 3
     - 12 s
   * - ``symbuf.bank``: a bank is released by one pulse per symbol, after
       its read has issued its last tone or the symbol was dropped, so a
       writer that keeps the feeder's credit rule never reaches a bank
       that holds a symbol
     - ``ane_symbuf`` at 512 points
     - symbols go to the banks in turn, and each opens only on its bank's
       credit, which reset and a release pulse set and an opening takes.
       The pairs then come at any pace, as a flush delivers them
     - 3
     - 12 s
   * - ``symbuf.hold``: with the channel update on, tone ``k`` of data
       symbol ``s + 1`` leaves only if the refresh pointer had passed tone
       ``k`` of symbol ``s`` in the cycle before its issue;
       ``symbuf.slot``: every tone of an update-on data symbol is issued in
       a cycle of its own parity; ``symbuf.train``: no training read starts
       while ``i_refresh_busy`` is high
     - ``ane_symbuf`` at 512 points, RAM stand-in
     - free pointer, busy flag, pause, flags, verdicts and context; update
       settings and midamble periods fixed for the run; the writer never
       reaches a full bank
     - 5
     - 3 to 6 s
   * - ``wstore.pingpong``: a weight bank is never read for one PPDU while
       a pass of either lane writes its even or odd half for another, and
       writes and reads come only from live PPDUs
     - two ``ane_wform`` lanes, ``ane_wstore`` and ``ane_detector`` at full
       size; the datapath has no observer and drops out
     - context entries in turn, free weight records and tones, the two
       lanes driven independently
     - 1
     - 40 to 137 s
   * - ``wstore.flags``: a header or MIMO flag rises, or the midamble count
       steps, only with its pass's last record once both lanes have written
       their last record; a header or MIMO pass's first record clears them,
       and a midamble pass keeps them
     - as ``wstore.pingpong``
     - as above
     - 1
     - about 200 s with the design's preparation (bitwuzla)
   * - ``wstore.reader``: within its own PPDU a bank is written only while
       training is read, and a data read never meets a write of its bank
     - as ``wstore.pingpong``, with a model of the symbol buffer's reader
       (training phases, then a data phase behind the pass's flag or count)
     - the two lanes in step inside the reader model
     - 1
     - as above
   * - ``wstore.refresh_half``: a refresh write never meets a read of the
       same half of its bank in one cycle, and no RAM half is read and
       written at once; ``wstore.refresh_bank``: a refresh write lands only
       in its own PPDU's bank, while no pass of another PPDU, nor of its
       own live PPDU, is open there, and no read of another PPDU meets it.
       The three properties above are proved again in the same run
     - as ``wstore.reader``, built with ``WSTORE_REFRESH``, plus a refresh
       writer on the store's write port
     - as ``wstore.reader``, and every data tone issued in a cycle of its
       own parity, no header tone after a PPDU's first data tone, a refresh
       record 5 cycles after its weight read, no entry freed while a
       refresh of its PPDU is in flight
     - 1
     - 153 s
   * - ``sequencer.search``: after an abort of the newest PPDU or a false
       alarm the detector is armed within the bound
     - ``ane_sequencer`` with issuer and report side, header timeout cut
       to 15 cycles or less
     - ENABLE set, no commit, detections only while armed, every event
       source pulsing at most once in 16 cycles
     - 7
     - 62 to 115 s
   * - ``sequencer.context``: an entry is freed only after the framer's
       done for its PPDU, numbers go in turn, the aborted bit sticks
     - as ``sequencer.search``
     - the framer's done only for PPDUs that hold an entry
     - 7
     - 62 to 115 s
   * - ``sequencer.gate``: while MLTF4 is held at the header gate, the wait
       count names its window start from the next cycle on, until the
       feeder takes MLTF4
     - as ``sequencer.search``
     - as ``sequencer.search``
     - 7
     - 62 to 115 s
   * - ``sequencer.order``: with the detector also firing while MLTF4 is
       held, a newer PPDU waits while the wait count still names the held
       window, and the entry and event rules hold
     - as ``sequencer.search``, built with ``FORCED_DETECT``
     - as ``sequencer.context``, but detections also while MLTF4 is held
     - 7
     - 72 s

The framer times are wall-clock times of the slowest of three ``make
formal`` runs with two proofs at a time, made while another proof ran on
the machine. The whole target took 3 minutes 11 seconds in that run and
1 minute 15 seconds in the last one, on a quieter machine. The other rows
were proved again after the two-lane change with ``make formal-symbuf``,
``formal-wstore`` and ``formal-sequencer``, one unit at a time. The weight
store's 121 s is its run on the integrated tree while the full
``make test`` shared the machine. The three sequencer properties are one
proof, so they share its time. After the refresh writes were added,
``make formal-wstore`` proved ``wstore`` in 137 s and ``wstore_refresh`` in
153 s, the two side by side.

The ``sequencer.order`` proof reads the same harness with ``FORCED_DETECT``
defined. The detector may then also fire while MLTF4 is held, which it never
does at the top level, so a newer PPDU can wait in the acquisition register
or its entry while the held window is still the oldest sample. The search
bound and the two invariants that rest on the arming rule are left out of
that proof. A cover run of the same harness (not part of ``make formal``)
reached a held MLTF4 with a PPDU in the acquisition register at step 20.

The ``wstore_refresh`` proof reads the weight ping-pong harness with
``WSTORE_REFRESH`` defined. The reader model then keeps the parity rule of
the refresh loop (specification, refresh loop) on every data tone, and a
refresh writer puts the refresh record of a data read on the store's write
port in the lane of its tone's parity, 5 cycles after the read. The loop
at the top is 347 cycles long, and the property rests only on the latency
being odd and fixed, so a short odd one keeps the proof small. Whether a
read issues a refresh is left free. The lanes are cut from this path and
the record goes straight to the store, because the lanes only delay it by
a fixed number of cycles. A refresh record that would meet a pass write is
not presented, since the lane mux never lets the two share a lane
(``a_refresh_outside_pass`` checks that in simulation). The harness's
context table frees no entry while a refresh of its PPDU is in flight.
Nothing in the proof covers that rule at the top, so a refresh of a PPDU
whose entry is freed early is a case for simulation
(``a_refresh_own_bank``).

The search bound is the specification's (abort table): inside the sequencer
an abort takes three cycles from its event pulse to the arm, plus one cycle
for each event served ahead of it, at most five. The proof splits it in
two. An event is queued in the cycle after its pulse and served within
``e`` cycles, where ``e`` (0 to 5) is its source's place in the priority
order. A served abort of the newest PPDU, or a false alarm, arms the
detector two cycles later unless a new detection has started. That gives
at most 1 + 5 + 2 = 8 cycles from the pulse, and a bad header adds its
decode cycle. An abort of a PPDU that the framer has already ended is void,
and its arming follows the last-sample rule instead. The sequencer's
``context`` property and the framer's ``done`` property together give the
specification's rule that an entry is freed only after the PPDU's last beat
has been accepted.

Each property also stands as a concurrent assertion in the unit's assertion
section, so every simulation checks it:

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - ``framer.order``
     - ``a_beat_continues``, ``a_full_beat``, ``a_no_bit_lost`` (packer),
       ``a_live_head_sent`` (framer)
   * - ``framer.abort``
     - ``a_abort_beat_once``, ``a_abort_beat_closes``
   * - ``framer.hold``
     - ``a_llr_stable``, ``a_llr_stable_valid``, ``a_hdr_stable``,
       ``a_hdr_stable_valid``
   * - ``framer.done``
     - ``a_quiet_done_owes_nothing``
   * - ``symbuf.order``
     - ``a_pair_ascends``, ``a_tone_ascends``, ``a_data_after_pilots``,
       ``a_read_ends_at_edge``, ``a_pair_parity``
   * - ``symbuf.bank``
     - ``a_no_overwrite``, ``a_release_full``, ``a_open_with_credit``,
       ``a_release_pulse``, ``a_credit_free``, ``a_read_bank_held``
   * - ``wstore.pingpong``
     - ``a_no_read_while_written``
   * - ``wstore.flags``
     - ``a_hdr_flag_rise``, ``a_mimo_flag_rise``, ``a_flag_clear``,
       ``a_mid_count_step``, ``a_mid_count_no_wrap``, ``a_mid_keeps_flags``
   * - ``wstore.reader``
     - ``a_mid_write_no_read`` (store), and the symbol buffer's read-gate
       assertions
   * - ``wstore.refresh_half``
     - ``a_refresh_clear_of_read``, ``a_refresh_one_tone``, ``a_write_parity``
       (store), ``a_weight_loop`` (top)
   * - ``wstore.refresh_bank``
     - ``a_refresh_own_bank``, ``a_pass_bank`` and ``a_refresh_outside_pass``
       (store). The store cannot see a read's PPDU, so the part about a
       read of another PPDU rests on the detector reading only for PPDUs
       that hold their entry
   * - ``sequencer.search``
     - ``a_event_served``, ``a_rearm``
   * - ``sequencer.context``
     - ``a_free_after_done``, ``a_entries_distinct``
   * - ``sequencer.gate``
     - ``a_held_covered`` and ``a_held_window_kept`` (sequencer),
       ``a_held_mltf4``, ``a_fresh_ltf1`` (issuer)
   * - ``sequencer.order``
     - ``a_held_covered`` and ``a_held_window_kept`` (sequencer), which the
       held-and-waiting case of ``test-sequencer`` reaches
   * - ``sequencer.midamble``
     - ``a_mid_in_period`` and ``a_mid_tag_zero`` (issuer)
   * - ``symbuf.cfo``
     - ``a_issue_with_verdict``
   * - ``symbuf.gate``
     - ``a_mid_after_pass``, ``a_hdr_after_pass``, ``a_data_after_pass``
   * - ``symbuf.hold``
     - ``a_read_after_refresh``
   * - ``symbuf.slot``
     - ``a_slot_parity``
   * - ``symbuf.train``
     - ``a_train_after_refresh``

Every test of ``make test`` runs with these assertions in place, and the
integrated design passed them all. After the two-lane change
``test-symbuf`` also passed when built by hand with Verilator 5.052
(``--binary --timing --assert``). The coverage run below builds every
testbench with Verilator.

Planted faults
~~~~~~~~~~~~~~

Every property was checked against a fault planted in a copy of the RTL
(never in the project). A fault counts as caught when its proof no longer
passes, and a bounded run of the same harness shows the counterexample
where one is short enough to find.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Property
     - Fault planted in the copy
     - Result
   * - ``framer.order``
     - packer drops the bits of a tone that run past slot 47
       (``part_nxt = spill`` made ``'0``)
     - proof fails, counterexample at step 6
   * - ``framer.order``
     - framer pops live heads of the streams it does not serve (liveness
       term taken out of ``pop``)
     - proof fails, counterexample at step 2
   * - ``framer.abort``
     - an abort beat leaves its PPDU open (``open_nxt`` keeps ``open_r``)
     - proof fails, counterexample at step 4
   * - ``framer.hold``
     - output register reloads under backpressure (``out_free`` tied high)
     - proof fails, counterexample at step 4
   * - ``framer.done``
     - a quiet done ignores a beat still on the port (port term taken out
       of ``owed``)
     - proof fails, counterexample at step 4
   * - ``symbuf.order``
     - LTF1 read steps by two tones
     - proof fails, counterexample at step 4
   * - ``symbuf.order``
     - a data tone next to a pilot steps by three
     - proof fails in the induction step. A data tone is first read
       after an LTF1 read of 515 tones, which no bounded run reaches
   * - ``symbuf.bank``
     - a bank still filling is released when its PPDU drops (``rd_full``
       taken out of ``release_bank``)
     - proof fails, counterexample at step 2
   * - ``symbuf.bank``
     - a paused read releases its bank at the last tone before issuing it
     - proof fails in the induction step. The shortest read is 480
       tones, which no bounded run reaches
   * - ``symbuf.hold``
     - no hold, a compare one tone short, a compare without the PPDU
       number, or a hold on the first data symbol after a midamble
     - proof fails, each of the four. The hold after a midamble breaks the
       invariant on the latched hold at step 3 of the base case (the free
       writer may end a symbol after one pair), and the others fail in the
       induction step
   * - ``symbuf.slot``
     - no slot rule
     - proof fails in the induction step
   * - ``symbuf.train``
     - a training start that ignores ``i_refresh_busy``, or one that
       ignores it for LTF1
     - proof fails, counterexample at step 4
   * - ``wstore.pingpong``
     - detector reads weights for an aborted PPDU (``!ctx.aborted`` taken
       out of ``keep``)
     - proof fails, counterexample at step 4
   * - ``wstore.pingpong``
     - weight former writes records of dead PPDUs (``ctx_live`` taken out
       of ``wwr_nxt.valid``)
     - proof fails in the induction step. A bounded run to 22 steps did
       not finish in 10 minutes (a record reaches the store 17 cycles after
       it enters the former)
   * - ``wstore.flags``
     - a first MIMO record leaves ``mimo_done`` set
     - proof fails in the induction step. A bounded run to 22 steps did
       not finish in 10 minutes
   * - ``wstore.refresh_half``
     - refresh latency of 4 cycles, an even one (harness copy)
     - ``wstore_refresh`` fails in the induction step, on the read-half
       check and on a RAM half read and written at once
   * - ``wstore.refresh_half``
     - reader without the parity rule (harness copy, with the parity
       invariants taken out too)
     - ``wstore_refresh`` fails in the induction step, on the same two
       checks
   * - ``wstore.refresh_bank``
     - detector reads weights for a PPDU that no longer holds its entry
       (PPDU compare taken out of ``keep``)
     - ``wstore_refresh`` fails in the induction step, on the ping-pong
       checks of the read, which the solver reports first
   * - ``wstore.refresh_bank``
     - entries freed while a refresh of their PPDU is in flight (harness
       copy)
     - ``wstore_refresh`` fails in the induction step, on the refresh
       writer's invariant that a record's PPDU holds its entry. With that
       invariant also taken out, it fails on the landing checks (the entry
       holds another PPDU, and another PPDU's pass is open in the bank)
   * - ``sequencer.search``
     - only a header abort of the newest PPDU returns it to search
     - proof fails, counterexample at step 5
   * - ``sequencer.context``
     - an abort frees the entry instead of marking it aborted
     - proof fails, counterexample at step 6
   * - ``sequencer.context``
     - a done event frees its slot without checking the PPDU number
     - proof still passes: under the harness's rule that the framer ends
       only PPDUs that hold an entry the fault cannot act, so the line
       went on to the fault above
   * - ``sequencer.gate``
     - the held MLTF4 window is left out of the wait count
     - proof fails in the induction step

The counterexample steps come from a bounded run of the faulty copy (24
steps for the framer, 16 for the symbol buffer, 8 for the weight store and
12 for the sequencer). A fault that the bounded run cannot reach
still breaks the proof in the induction step, as the rows say.

The four refresh rows were planted in scratch copies of the present tree
and were not committed. No bounded run was made for them, because a data
read comes only after a whole header pass has gone through a lane of 18
stages.

The symbol buffer and weight store rows were planted in the RTL before the
two-lane change. On the present RTL, three faults planted in the symbol
buffer and one in the weight store's flag logic each made its proof fail.
At depth 3 the base case cannot reach an output of either unit, so the
induction step does the checking.

What the proofs leave out: bandwidths other than 80 MHz in the symbol
buffer, carrier commits and ENABLE changes in the sequencer, the FIFO
itself, and the feeder's side of the bank rule, which the symbol buffer
proof assumes and the feeder's own assertion checks in simulation. The
pass flags are kept per bank, and the store clears both flags of a bank
when its context entry goes to a new PPDU, so a flag of the PPDU two back
cannot open a new PPDU's HDR gate. ``a_flags_cleared_on_reassign`` checks
that in simulation, and no proof covers it.

Coverage
--------

The simulator counts no line or branch coverage, so the unit and top-level
testbenches also run under Verilator 5.052 for it. ``make coverage`` builds
the testbenches of its tests with ``--coverage-line --coverage-user``, one
binary per testbench in ``$(BUILD)/coverage/obj``. It then runs each test of
the set below through its own make rule, with the seed, plusargs and
stimulus of ``make test``. Each run writes its own data file.
``verilator_coverage`` merges them and ``dv/coverage/check_coverage.py``
counts the result.

.. list-table::
   :header-rows: 1

   * - Step
     - What it does
   * - build
     - one Verilator binary per testbench with the flags of
       ``dv/top/verilator.mk`` and ``--prefix Vtop``. The main is
       ``dv/coverage/ane_cov_main.cpp``, which exits 1 after an ``$error``
       or a run that ends without ``$finish``. ``dv/coverage/coverage.vlt``
       turns line and branch counting off in ``dv/``, which shortens the
       runs. The covergroups still count. Verilator's run-time objects
       (``verilated.o`` and its kin) compile to the same bytes for every
       testbench (their checksums matched those of the CSR and FIFO unit
       builds), so they are compiled once, for the empty top
       ``dv/coverage/ane_cov_runtime.sv``, and copied into each build.
       That saves 25 to 30 s of processor time per build.
   * - run
     - ``JOBS`` tests at a time, the top-level tests first. Stimulus that
       ``make test`` left in ``$(BUILD)`` is copied in and kept when its key
       still matches the model and the case.
   * - verdicts
     - ``dv/summarize.py`` against ``dv/known_issues.txt`` and
       ``dv/coverage/known_issues.txt``, which lists the tests that fail
       under Verilator alone
   * - count
     - every line and branch point of ``rtl/``, summed over instances and
       testbenches, so a point counts as hit when any instance in any test
       reaches it. The exclusions below are taken off, and
       ``verilator_coverage --report summary`` recounts the remaining points
       as a cross-check.
   * - check
     - at least 90 % of lines and 90 % of branches, and every required
       cover bin hit. A missing data file, an unparsed line, an exclusion
       that matches nothing and a required bin missing from the data all
       fail the target.

The report goes to ``$(BUILD)/coverage``: ``coverage.dat`` (every point),
``coverage_rtl.dat`` (the counted points, for ``verilator_coverage
--annotate``), ``uncovered.txt``, ``excluded.txt`` and ``cover_bins.txt``.
``COV_KEEP=1`` reruns the binaries already built, whatever changed since.

The coverage run takes only the tests of ``COV_SET`` in
``dv/coverage/coverage.mk``. They are the cheapest set of tests, by measured
seconds, that hits every counted line and branch and every required cover
bin that a run of all tests hits. The informational bins are not kept, and
the set loses some of them (below). Only the binaries of the testbenches
that the set uses are built. Which unit test uses which testbench is read
from the simulator calls in each folder's ``test.mk``.

``make coverage COV_MEASURE=1`` runs every test but those of
``COV_UNMEASURED`` (below), and each test leaves its data files and its wall
time (``seconds``) in its folder. ``make coverage-contribution`` then reads
that run. For each test it takes the line and branch points of ``rtl/`` that
the test reaches, after the exclusions below, and the cover bins it hits, and
it lists the points that only one test reaches. The tests that alone hit a
point are taken first. For the rest, points hit by the same tests are merged
and the cheapest cover is searched exactly, by branch and bound from a greedy
set. The script prints the proposed set, its seconds and the informational
bins it loses. It fails when ``COV_SET`` loses a counted point or required
bin of the run, or leaves out a test that the run did not measure.
``COV_RUN`` and ``COV_TIMES`` (a file of test, seconds and verdict lines)
point it at a run made elsewhere.

The set was chosen on a run of the 85 tests of the former coverage list on
commit ``cc09ea1`` on six cores, with the wall seconds of each test. The
data of ``test-chan_update`` and ``test-tracker`` were then replaced by
coverage runs of these tests on this tree, where their vectors carry pilots
of data symbols 126 to 508 on four streams. Their seconds stay those of the
``cc09ea1`` run. With them, the wrap of the pilot sequence index modulo 127
(``index >= S7_LEN``) in the channel updater and in the pilot tracker is hit
by unit tests, where before only ``top_drift_slow_320`` (359 s) reached it.
On symbols 254, 381 and 508 a missed wrap flips the pilot sign of stream 3,
and both tests failed on a copy of the RTL with the wrap taken out. The 85
tests reach 2,620 counted points and required bins and 146 informational
bins in 2,849 s. The set holds 26 of them with 454 s, 14 of which alone hit
a point.

The 59 tests left out (2,395 s) add only informational bins, 71 of them: 54
of the cross of all four mode fields (``cg_mode.x_mode``), 6 of streams by
modulation, 5 of bandwidth by modulation, 2 of commit bandwidth by busy
state, 2 of end reason by soft-bit beats and 2 changes of the live
bandwidth. Keeping every bin as well would take 55 tests and 1,952 s.

Three groups of tests were not in the ``cc09ea1`` run. The 30 top-level
tests in the table below were left out on an earlier run of every test, on
commit ``869f5a7``, in which none of them reached a point that the other
tests missed, and they stay out. ``make coverage-contribution`` on the
``cc09ea1`` run fails for that reason and names them. The unit tests
``lane_mux``, ``lane_mux_both`` and ``refresh_loop`` came later and have not
been measured, so they are in ``COV_SET``. The tests of ``COV_UNMEASURED``
have never run under coverage, for the reasons further below.

.. list-table::
   :header-rows: 1

   * - Left out on the ``869f5a7`` run
     - Cycles
   * - ``top_drift_fast_320``
     - 1,286,850
   * - ``top_throughput_short``
     - 873,119
   * - ``top_overflow_80``, ``top_long_fast_80``, ``top_long_slow_80``,
       ``top_cfo_wrap``, ``top_reset``, ``top_rank_deficient_80``
     - 111,148 to 216,626 each
   * - ``top_accuracy_fast_320``, ``top_accuracy_slow_320``,
       ``top_two_lane_ready_320``, ``top_two_lane_stall_2us_320``,
       ``top_two_lane_stall_5us_320``, ``top_two_lane_stall_10us_320``,
       ``top_commit_320_80``, ``top_bpsk_80``, ``top_stall_80``,
       ``top_mimo_2x2``, ``top_dead_antenna_80``, ``top_stall_recovery_80``
     - 62,822 to 92,201 each
   * - ``top_ppm_fast_80``, ``top_ppm_slow_80``, ``top_ppm_fast_320``,
       ``top_mimo_4x4``, ``top_smooth_on_80``, ``top_smooth_off_80``,
       ``top_two_path_320``, ``top_sidelobe_320``, ``top_snr_fast_320``,
       ``top_snr_slow_320``
     - 35,896 to 43,238 each

The set holds on the tree it was measured on. A later change of the RTL or
of a test can move a point to a test that is left out, which the run does
not see until the 90 % limits or a required bin fail. A run with
``COV_MEASURE=1`` followed by ``make coverage-contribution`` checks the set
again and measures the tests above that the ``cc09ea1`` run left out. A new
test joins the coverage run only once it is added to ``COV_SET``, and it
stays there until such a run shows that it adds nothing.
The three dense channel tests (``test-top_dense_80``, ``_320`` and
``_lone_80``) and the six long channel tests (``test-top_long_three_*``,
``_equal_*`` and ``_cp8_*``) are not in ``COV_SET`` and their contribution
was not measured. The unit tests of the confirmation, ``test-fine_timing`` and
``test-sync_collide`` (the sync cases on the register-file model that
returns unknown words), are in it.

The model's self-test runs no RTL. ``top_throughput`` (26 million cycles)
would take about four hours of a loaded core under coverage. It plays the
PPDU of ``top_throughput_short`` 50 times with 200 symbols instead of 5
times with 60, on the same flow, so that it adds no point is reasoned, not
measured.

The seven long midamble tests are left out by reasoning as well:
``top_mid_throughput_320`` (2.6 million cycles), ``top_mid_doppler_320``
(two runs of about 0.6 million), ``top_mid_accuracy_320`` and the four
``top_mid_limit_*`` tests (1.3 to 1.5 million each). They run the same
midamble flow as the short midamble tests that were measured
(``top_mid_targets_80``, ``_160`` and ``_320``, ``top_mid_streams_80`` and
``_320``, ``top_mid_edges_80``, ``top_mid_abort_80``, ``top_mid_stall_80``,
``top_mid_overlap_80``, ``top_mid_range_80`` and ``top_mid_cfo_wrap_80``),
only over more symbols, at the length limit or on a moving channel.

Four long channel-update tests are left out by the same kind of reasoning:
``top_track_throughput_320`` (four PPDUs of 200 symbols, 2.6 million
cycles), ``top_track_benefit_320`` (three runs of about 0.5 million),
``top_track_accuracy_320`` and ``top_track_doppler_320`` (about 0.6 million
each). Under coverage the simulation runs at about 2,700 cycles a second, so
these four alone would add about 40 minutes of one core. They run the
update's flow of the short update tests that were measured
(``top_track_targets_80`` and ``_320``, ``top_track_streams_80`` and
``_320``, ``top_track_toggle_80``, ``top_track_abort_80``,
``top_track_hold_80``, ``top_track_static_80`` and the three
``top_track_stall_*_320`` tests) over more symbols or on a moving channel,
and ``test-chan_update`` drives the updater through every modulation, the
gate and the skipped symbols.

Each coverage binary keeps only itself and its build log, and each test's
copied stimulus is removed once the test has passed, so that the run fits
on a machine with little free disk.

The unit tests that take ``SIM_RANDOM_STATE`` run from Verilator's zero
start state here. Their random start states run under the simulator in
``make test``.

Five unit testbenches needed small changes to run under Verilator 5.052,
with their checks unchanged. Inside a loop, ``$finish`` leaves the loop and
runs the statements after it, which fired the watchdog of the demapper,
detector, pilot tracker and symbol buffer testbenches after they had passed.
Also, two non-blocking writes to one variable in one cycle, made by a loop in
a suspended process, can keep the first write. The symbol buffer testbench
lost the first word of a symbol that way, and the sync testbench lost the
restart of its case 17. Both now write each driven variable once a cycle.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists each exclusion with its reason. No RTL
line was excluded because no test reaches it. The two octants of the twiddle
lookup below are out because no input can reach them.

.. list-table::
   :header-rows: 1

   * - Points
     - Reason
   * - every point of ``rtl/macro_models/``
     - simulation models of the PDK's RAM macros, which are not the product
   * - line points of case items and if branches that return from a
       function
     - Verilator 5.052 places the line counter of such a branch after the
       ``return``, so it reads 0 however often the branch runs. A small
       example showed it: a case of returns read 0 on every item while the
       same case with assignments counted. The branch points of the same
       items count, and they stay in.
   * - octants 6 and 7 of ``ane_fft_twiddle_lut``
     - the lookup covers the whole circle, but the radix-2 split asks for
       W(N)^n with the pair n below N/2, under half the circle, and an SDF
       twiddle for at most 3 (DELAY - 1) of its 4 DELAY steps, under three
       quarters. A stale pair of a larger FFT could only reach them in the
       two cycles after a size change, with no valid sample, and only after
       a window that stopped part-way.

Cover points
~~~~~~~~~~~~

``dv/top/ane_tb_cover.sv`` holds the covergroups of the test plan. They
sample the ports of the block and what the testbench knows of the case, and
compile under the simulator and Verilator alike. Verilator ignores
``binsof``, so the crosses are plain, and its ``get_coverage()`` returns 0,
so the bins are read from the data file. ``dv/coverage/cover_bins.txt``
lists the required bins with the reason for each. The other bins are
collected and listed in ``cover_bins.txt`` of the report.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled
     - Bins
     - Required
   * - ``cg_mode``
     - each report of a received PPDU, with the bandwidth, CP, stream count
       and modulation of the case's PPDU
     - each of the four fields, and the crosses bandwidth x CP, bandwidth x
       streams, bandwidth x modulation, streams x modulation and all four
     - every bin of the four fields, bandwidth x CP and bandwidth x streams
   * - ``cg_end``
     - each report
     - reason 0 to 5, soft bits sent before the end, abort beat sent
     - every reason, an abort beat
   * - ``cg_stream``
     - the end of each decoder stall (TVALID high, TREADY low)
     - stall length 1, 2 to 15, 16 to 255 and 256 cycles or more, and the
       beat it held (first of the PPDU, inside, TLAST, abort)
     - lengths 1, 2 to 15 and 256 or more, each beat but the abort beat
   * - ``cg_pause``
     - the end of each gap in TVALID inside a PPDU while TREADY is high
     - gap length as for stalls
     - every length
   * - ``cg_side``
     - header request stalls, report stalls, a non-zero ``CNT_RPT_DROP``
     - one bin each
     - all
   * - ``cg_bank``
     - each header request
     - the weight bank (low bit of the PPDU number), and whether the PPDU in
       the other bank still delivers soft bits
     - each bank with the other bank idle and busy
   * - ``cg_commit``, ``cg_commit_state``, ``cg_live``
     - APB writes of ``COMMIT``, reads of ``COMMIT`` and ``STATUS``, reads
       of ``CARRIER_LIVE``
     - bandwidth committed, commit while idle or while a PPDU is in flight,
       commit seen pending and taken, each change of the live bandwidth
     - every bandwidth, idle and busy, pending and taken

Results
~~~~~~~

The first column of figures comes from ``make coverage JOBS=2`` with the
set above (29 tests), pinned to two cores that other jobs shared, without
stimulus from an earlier ``make test``. The second is the run of the 85
tests of the former list on commit ``cc09ea1`` that the set was chosen on,
also made by ``make coverage``.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``COV_SET``
     - 85 tests, ``cc09ea1``
     - Target
   * - Lines of ``rtl/``
     - 1,279 of 1,307, 97.9 %
     - 1,279 of 1,307, 97.9 %
     - 90 %
   * - Branches of ``rtl/``
     - 1,272 of 1,304, 97.5 %
     - 1,272 of 1,304, 97.5 %
     - 90 %
   * - Points excluded
     - 109
     - 109
     -
   * - Cover bins hit
     - 144 of 419
     - 215 of 419
     -
   * - Required cover bins hit
     - 69 of 69
     - 69 of 69
     - all
   * - Tests passed
     - 28 of 29, and ``lane_mux_both``, a listed known issue
     - 85 of 85
     - all

In the two-core run of ``.ci/run`` on ``82bf9b7`` (section Measured time),
after the top level's refresh checks and the updater's framing assertions
were added, the set gave 1,295 of 1,323 lines (97.9 %), 1,287 of 1,320
branches (97.5 %), 144 of 419 bins and 69 of 69 required bins. On
``c036b1b``, with the updater's bin delay line split from its tags, it gave
1,296 of 1,324 lines and the same branches and bins. The tests added after
the set was chosen (``test-top_track_train_wait_80`` and
``test-top_track_stall_mid_10us_1ss_320``) are not measured under
coverage. In the two-core run on ``ae9a53f`` of release 1.0.5, with the
second timing reference and the new ``T0`` rule, the set gave 1,356 of
1,385 lines (97.9 %), 1,364 of 1,396 branches (97.7 %), 144 of 419 bins
and 69 of 69 required bins. The long-channel tests of that release are not
in the set.

The required bins that the first run missed (a header field out of range,
2 and 3 streams at 160 MHz, 3 streams at 320 MHz, and bank 0 written while
bank 1 still delivers soft bits) are hit by the cover tests of the testbench
page. The bank bin is hit once, by ``test-top_bank_overlap_80`` with a slow
decoder, so a change of latency could lose it.

In the first run, on an earlier tree, no top-level test reached a point
that the others missed, and the unit tests added 18 points of their own
(common RAM 6, framer 5, sequencer 4, detector 2, channel estimator 1).
``uncovered.txt`` lists the points that no test reaches, the same 60 in both
runs above. They have not been reviewed one by one. Among them are functions
that build constant tables at elaboration, such as the pilot tracker's
sequence tables, whose statements never run in simulation.

The 16 coverage binaries of ``COV_SET`` took 19 minutes to build on the
two cores, while the machine's load average stayed around 12 to 16. The
top-level testbench took about 8.5 minutes and each unit testbench about 70
s, the last 13 of them two at a time (472 s). In the run of the figures
above the tests then took 764 s of wall time, two at a time, with their
stimulus generation. ``top_track_streams_320`` was the longest at 180 s.

Continuous integration
----------------------

``.ci/run`` installs NumPy and SciPy, checks that every tool is on the path
and runs the targets of ``make lint test elab coverage formal mutants`` one
after the other, with ``JOBS`` set to the number of cores. It prints the wall
time of each (``phase test: 2400 s``). CI must pass within 120 minutes on a machine with two
cores, and it aims at half an hour.

``make test`` holds every test, the requirement's 50-PPDU throughput run
included, because every target must be measured by the test target. It
starts the longest tests first (``LONG_TESTS`` in the Makefile), so the
throughput run and the long midamble and drift runs begin at once and the
short tests fill the other jobs to the end. ``make coverage``,
``make formal`` and ``make mutants`` run ``JOBS`` at a time as well.
Coverage takes its tests in the same order, and formal starts its longest
proofs first (``FORMAL_PROOFS`` in ``dv/formal/formal.mk``).

Measured time
~~~~~~~~~~~~~

The table gives ``.ci/run`` on fresh clones with an empty HOME, pinned to
two cores with ``taskset``, and once on all eight cores of the same machine
with nothing else running. The runs on ``04607b5`` (nothing else running)
and ``ae9a53f`` (gate-level runs, a layout and a simulation beside it) are
those of release 1.0.5, whose commits after ``ae9a53f`` change documents
only; the 50-PPDU throughput run simulated at 15,913 and 14,742 cycles a
second in them (1,625 and 1,754 s), because every top-level test now
simulates the second timing reference. The run on ``f5ab348`` is that of release 1.0.4,
with synthesis of the whole block, a layout and the dense sweep beside it,
and the one on ``970b4e7`` that of release 1.0.3, with layout proofs and a
gate-level check beside it. The two-core run on
commit ``c036b1b`` had synthesis of
the whole block, gate-level runs and a layout beside it, and the one on
``82bf9b7`` had layouts and a simulation. Between ``82bf9b7`` and
``a401e11`` the commits change documents, layout settings and the line
numbers of the planted-fault table. ``c036b1b`` adds two top-level tests,
one more four-state test and the present update gate.

.. list-table::
   :header-rows: 1

   * - Phase
     - Two cores, ``04607b5``
     - Two cores, ``ae9a53f``
     - Two cores, ``f5ab348``
     - Two cores, ``970b4e7``
     - Two cores, ``c036b1b``
     - Two cores, ``82bf9b7``
     - Eight cores, ``a401e11``
   * - lint
     - 20 s
     - 15 s
     - 9 s
     - 8 s
     - 21 s
     - 22 s
     - 19 s
   * - test
     - 3,546 s (159 tests, seven listed known issues)
     - 3,769 s (159 tests, seven)
     - 1,382 s (152 tests, three listed known issues)
     - 1,026 s (149 tests, three listed known issues)
     - 2,967 s (133 tests, one listed known issue)
     - 3,472 s (131 tests, two)
     - 1,679 s (131 tests, two)
   * - elab
     - 1 s
     - 1 s
     - 1 s
     - 0 s
     - 1 s
     - 2 s
     - 1 s
   * - coverage (29 tests)
     - 1,004 s
     - 892 s
     - 405 s
     - 325 s
     - 914 s
     - 913 s
     - 280 s
   * - formal (22 properties, 8 proofs)
     - 321 s
     - 298 s
     - 147 s
     - 112 s
     - 302 s
     - 311 s
     - 117 s
   * - mutants (56 planted faults, 48 until ``f5ab348``, 44 until ``970b4e7``)
     - 140 s
     - 120 s
     - 39 s
     - 32 s
     - 105 s
     - 89 s
     - 52 s
   * - whole of ``.ci/run``
     - 5,035 s (84 minutes)
     - 5,098 s (85 minutes)
     - 1,984 s (33 minutes)
     - 1,504 s (25 minutes)
     - 4,314 s (72 minutes)
     - 4,814 s (80 minutes)
     - 2,151 s (36 minutes)
   * - CPU time (user and system)
     - 9,836 s
     - 9,969 s
     - not measured
     - not measured
     - 8,463 s
     - 9,396 s
     - 9,762 s

In the run on ``f5ab348`` the 50-PPDU throughput run simulated at 31,369
cycles a second (825 s), and in the run on ``970b4e7`` at 43,651 (592 s), against 12,267 in the run on ``c036b1b``, so the
machine, not the suite, made most of the difference. On two cores the test
phase is the largest part. In the run on ``c036b1b``
its simulations ran for 5,139 s in all, 2,108 s of them in the
requirements' 50-PPDU throughput run (25.9 million cycles at 12,267 cycles
a second on one core), which leaves 3,031 s for the other 132 tests. On
``82bf9b7`` the simulations ran for 6,058 s, 2,517 s of them in the
throughput run (10,277 cycles a second), and 3,541 s in the other 130
tests, so the load beside the run moves the figure by several minutes. The next longest were
``test-top_mid_throughput_320`` (297 s), ``test-top_track_throughput_320``
(246 s) and ``test-top_track_benefit_320`` (175 s). The phase is bound by
the cores, not by the throughput run, so threads for that run would not
shorten it.

The cuts of this release, each measured on its own:

.. list-table::
   :header-rows: 1

   * - Change
     - Before
     - After
   * - coverage set chosen by measurement (section Coverage)
     - 85 tests, 2,849 s of test runs on six cores
     - 29 tests, 454 s of the same runs, and 16 binaries instead of 24
   * - four states kept for 11 short top-level tests, not 20 (section
       Start state)
     - 655 s of the 20 tests on six cores
     - the nine others run about three times faster in two states
   * - one build cache for the four-state runs (``SIM_CACHE``)
     - 3.9 s to start ``test-top_registers``
     - 0.7 to 1.0 s once the design is cached, so 19 of the 20 top-level
       four-state runs start from the cache
   * - channel model's tap sum and resampler
     - 478 s of stimulus for the 107 cases, one core
     - 364 s, with every file identical
   * - planted-fault runs stop at the first error and share each test's
       vectors
     - 371 s of CPU time for the table
     - 149 to 192 s
   * - weight store proofs cut their data paths before optimizing
     - 117 s (84 s preparing the design)
     - 83 s (15 s preparing), measured side by side on one core

On eight cores the throughput run, on two threads at 15,553 cycles a
second, set the test phase (1,663 s of its 1,679 s).

The throughput run gets no cut, because every target must be measured by
``make test`` and the run cannot be shortened below its case. Neither do
the midamble and channel-update cases, which are as short as their cases
allow.

Cores of their own
~~~~~~~~~~~~~~~~~~

Every simulation of ``make test`` and ``make mutants`` runs through
``dv/cpu_slot.sh``, which holds a lock per core in ``CPU_LOCKS`` and pins the
run to the cores it holds (one, or ``LONG_THREADS`` for the throughput
run). The simulator keeps a second thread busy beside each run. Two runs of
``test-top_mimo_4x4`` side by side on two shared cores took 19.1 s, and
pinned one to a core 16.3 s, on a loaded machine. The model's linear
algebra runs on one thread (``OPENBLAS_NUM_THREADS``), since its matrices
are 4x4.

Start state
~~~~~~~~~~~

The requirements ask for tests from a random start state. The unit tests
that name a module in ``SIM_RANDOM_STATE``, and every top-level test outside
the list below, run the design in two states from a random start state drawn
from the test's seed. A run in four states from unknown values is the
stricter check, because an unknown value that reaches a port fails
``a_known_controls`` or ``a_known_payload``, and a two-state design cannot
show one. It is also about three times slower. We therefore keep four
states for fifteen short top-level tests that together take every
bandwidth, MIMO, reset under traffic (one-cycle resets included), the error, abort and timeout paths, a
commit, a midamble, the channel update with its refresh hold and the
registers through the design (``TOP_FOUR_STATE`` in ``dv/top/test.mk`` and
``dv/top/test_robust.mk``):

.. code-block:: none

   top_registers top_reset top_bpsk_80 top_mixed_160 top_mixed_320
   top_mimo_4x4 top_bad_crc top_hdr_timeout top_commit top_abort_ltf2_320
   top_mid_abort_80 top_track_hold_80 top_reset_pulse_stf_80
   top_reset_pulse_hdr_80 top_reset_pulse_data_80

The update's test joined the list after the first four-state run with the
update on (``make test-gate_track``, the gate-level case on the RTL) failed
in the top level's refresh assertions. Their bookkeeping indexed its arrays
by the signed tone, so every negative tone fell outside them, where a
four-state run reads x and drops the write, while a two-state run wraps
the index. The bookkeeping now indexes by the tone's bits. A search of the
RTL found no other array indexed by a tone.

An unknown value that only the other tests would reach, such as one behind
decoder backpressure or a stall, a truncated PPDU, a CFO wrap, a header or
midamble field at its range limit, a refused commit, a catch-up of the
feeder, drift over 512 symbols or a midamble past the first few, is not
caught. Nine tests ran in four states until the CI time was cut
(``top_mixed_80``, ``top_backpressure``, ``top_mimo_2x2``,
``top_truncated``, ``top_rpt_overflow``, ``top_cfo_wrap``,
``top_header_range_80``, ``top_mid_range_80`` and
``top_commit_refused_80``), and they passed there in the measured
run of commit ``cc09ea1``. A new short test that exercises a path
the list misses belongs in the list.

In a ``make test`` with ``JOBS=2`` pinned to two cores, the 20 tests in four
states simulated 2.3 million cycles in 820 s (2,800 cycles per second), and
the 69 in two states 45.9 million in 4,455 s (10,300 cycles per second, the
throughput run at 14,758). Alone, ``test-top_bpsk_80`` (84,134 cycles) gave
these wall times.

.. list-table::
   :header-rows: 1

   * - Start state
     - One core
     - Two cores
   * - four states from unknown values
     - 24 s (3,500 cycles per second)
     - 16.7 to 21.3 s
   * - two states from a random state
     - 13.7 s (6,700 cycles per second)
     - 14.4 s (8,135 cycles per second)

Simulator threads
~~~~~~~~~~~~~~~~~

The simulator can spread one run over several threads (``SIM_THREADS``). We
ran ``test-top_throughput_short`` (873,119 cycles) on one, two and four
threads on the shared 8-core machine. The table gives the simulation time
from the speed line, in seconds, with the machine's load average.

.. list-table::
   :header-rows: 1

   * - Runs
     - Load
     - 1 thread
     - 2 threads
     - 4 threads
   * - three pairs side by side
     - 13 to 18
     - 109, 168, 152
     - 118, 157, 157
     -
   * - three pairs, 4 threads first, then 1
     - 9 to 16
     - 90, 89, 98
     -
     - 84, 123, 119
   * - on four cores kept free with ``taskset``
     - 5 to 8
     - 82.6
     - 42.6
     - 46.7
   * - the same, once the load had risen
     - 11 to 12
     - 73.5
     - 107.8
     - 118.0

Two threads ran the simulation 1.8 times as fast when two cores were free
for them, and four threads were no faster than two. When the machine had more
work than cores, the threads waited for each other, and the run was no
faster or slower than on one thread.

On two or three cores the throughput run is not the longest path of
``make test``, since the other tests take longer than it together, so
threads would only move work from one core to the other. From four jobs on
it is the longest path, so the Makefile gives it two threads there
(``LONG_THREADS``) and runs ``JOBS - 1`` tests beside it, which keeps the
cores in use at ``JOBS``. ``LONG_THREADS=1`` turns this off on a machine
that other work shares.

Besides its simulation threads, the simulator uses threads for its build and
output, which ``SIM_BUILD_THREADS`` caps at one by default. On the eight-core
machine that halved the user time of a test with no loss of wall time. A
test pinned to two cores still used about 1.7 cores
(``test-top_bpsk_80``, 28 to 36 s of user time for 17 to 21 s of wall time),
with one build thread or eight and with one simulation thread alike, and
took 26 s pinned to one core. With ``JOBS=2`` on two cores the two tests
beside each other therefore run at about single-core speed each.
