# Aneto-OFDMRX

Aneto-OFDMRX is a 4x4 MIMO-OFDM inner receiver for 80, 160 and 320 MHz
carriers. It turns four antennas of 12-bit baseband samples into scaled soft
bits for an external LDPC decoder, with up to four spatial streams, BPSK to
4096-QAM and 512 to 2048-point OFDM at 156.25 kHz tone spacing. The RTL is
SystemVerilog on one 360 MHz clock, aimed at ASAP7.

```
 AXIS samples -> ingress buffer --------------------> feeder -> NCO -> 4 x SDF FFT
                  | power, count                       ^ bank credit       | bit-reversed
                  v                                    |                   v
              packet detector -> fine timing -> sequencer <------- symbol buffer (2 banks)
                                                   |                | training      | HDR, DATA
                                 channel estimator <----------------+               v
                                        |                                       detector
                      Gram -> Hermitian inverter -> weight former -> weight store   |
                                                                                    v
                                          LLR framer <- soft demapper <- pilot tracker
                                              |
                  AXIS soft bits, header request/response, reports, APB4 + IRQ
```

## Documents

| Document | Content |
| --- | --- |
| doc/specification.rst | receiver behaviour, limits, formats |
| doc/air_interface.rst | the signal: numerology, sequences, header |
| doc/interface.rst | ports and registers |
| doc/units/ | one page per unit |
| doc/design_review.rst | review findings and their tests |
| doc/known_issues.rst | failing tests, missed targets, missing features |
| tools/README.rst | the tools behind each make target |

## Running

```
make lint test elab
```

This is the test command, and CI runs it through `.ci/run`. The tools are
listed in tools/README.rst. The reference model needs Python 3.11 with
NumPy and SciPy.
