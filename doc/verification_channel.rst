Channel model and floating-point chain
======================================

The channel generator (``dv/dsc_model/channel.py``) produces the ADC words of
the reference channel, and the floating-point chain
(``dv/dsc_model/floatchain.py``) processes samples in double precision with
the algorithms of the block and none of its decimations. Both are written
from the specification and the formulas below. The generator keeps the
transmitted bits and symbols and several noiseless references, so a test can
measure the error at any point of the chain.

Channel model
-------------

The generator works on a record of W words of P samples per lane, sampled
at fs = 64 GSa/s, two samples per symbol at Rs = 32 Gbaud. Sample ``n`` of
the record is sample ``n mod P`` of word ``n div P``. The record is computed
with ``guard_symbols`` extra symbols at each end, which are cut away, so the
record is a linear segment of an endless signal. With a guard of zero the
record is exactly periodic, which the self-tests use for closed forms.
Frequency-domain steps use numpy.fft's convention, with positive frequencies
above the carrier.

The impairments are applied in the order of the physical link. Every one is
off at its zero value.

.. list-table::
   :header-rows: 1
   :widths: 18 44 20 18

   * - Step
     - Model
     - Parameter
     - Reference channel
   * - symbols
     - independent random bits per polarization, Gray mapped as in the LLR
       word (bit 0 and 1 the in-phase and quadrature sign bits, 0 for a
       positive component; in 16QAM bit 2 and 3 the amplitude bits, 0 for
       the inner level), unit mean energy
     - ``modulation``
     - QPSK or 16QAM
   * - pulse
     - root-raised cosine, ``H_tx(f) = 2·sqrt(RC(f))`` on the upsampled
       symbols, so the sample power per polarization is 1 and the matched
       filter ``sqrt(RC(f))`` returns the symbol at its instant
     - ``rolloff``
     - 0.1
   * - transmit laser
     - ``exp(jφ_tx[n])``, a Wiener process with independent increments of
       variance 2π·Δν/fs and a uniform start
     - ``linewidth_hz`` (Δν)
     - 100 kHz
   * - dispersion
     - ``exp(+j·π·D·L·λ²·f²/c)`` with λ = 1550 nm, D·L in ps/nm
       (1 ps/nm = 10^−3 s/m)
     - ``cd_ps_nm``
     - 25,000
   * - sampling phase
     - delay ``exp(−j2π·f·τ_s/fs)``, τ_s in samples, drawn uniformly in
       [0, 2) when not given
     - ``sampling_phase``
     - random
   * - fixed polarization state
     - Haar-random 2x2 unitary U_in before and U_out after the DGD
     - ``random_polarization``
     - on
   * - DGD
     - ``diag(exp(−jπ·f·τ), exp(+jπ·f·τ))`` between U_in and U_out
     - ``dgd_ps`` (τ)
     - 20 ps
   * - rotation
     - rotating Jones matrix ``[[cos θ, −sin θ], [sin θ, cos θ]]`` with
       θ(t) = θ0 + ω·t and θ0 uniform when the random state is on
     - ``rotation_rad_s`` (ω)
     - 50 krad/s
   * - local oscillator
     - ``exp(j(2π·Δf·t − φ_lo[n]))`` with φ_lo a second, independent Wiener
       process of the same linewidth
     - ``freq_offset_hz`` (Δf)
     - 150 MHz, up to ±3 GHz
   * - phase steps
     - the received phase steps by a given angle from a given sample on, as
       in a cycle slip of the carrier recovery
     - ``phase_steps``
     - none
   * - noise
     - circular complex Gaussian per polarization of variance
       σ² = 2/(Es/N0) per sample, against unit symbol energy
     - ``esn0_db``
     - per test
   * - IQ imbalance
     - per polarization ``I = Re(s)``, ``Q = g·(Im(s)·cos φ − Re(s)·sin φ)``
     - ``iq_gain`` (g), ``iq_phase_deg`` (φ)
     - off
   * - lane skew
     - fractional delay of each real lane by τ_l samples, in the frequency
       domain
     - ``skew_samples``
     - off
   * - ADC
     - lane times ``128/(k·√½)`` plus the DC offset in LSB, rounded to the
       nearest integer (ties up) and clipped to −128 to 127, so the clip
       level is k times the nominal rms of one lane
     - ``adc_clip_rms`` (k), ``dc_offset_lsb``
     - k = 4, no offset

With k = 4 the rms of a lane is 32 LSB. Because the pulse filter maps unit
symbol energy to unit sample power at two samples per symbol, noise of
variance σ² per sample leaves σ²/2 after the matched filter, which makes the
ratio at the symbol instants exactly Es/N0 = 2/σ². The noise is added after
the local oscillator, which is equivalent for circular noise. The laser phase
noise of the transmitter passes through the fibre and that of the local
oscillator does not, so equalization-enhanced phase noise appears as in a
real link. The delay spread of the occupied band (1 + 0.1)·Rs is
``|D·L|·λ²·1.1·Rs·fs/c`` samples, 451 samples at 25,000 ps/nm.

The generator returns the ADC words as an int8 array of shape (W, 4, P) with
lanes XI, XQ, YI and YQ, the bits (2, K, 4) and symbols (2, K) with symbol
``k`` at sample ``2k + τ_s``, and these references:

.. list-table::
   :header-rows: 1

   * - Name
     - Content
   * - ``transmitted``
     - transmit waveform, delayed by the sampling phase only
   * - ``clean``
     - received field before noise and the receiver front end
   * - ``undispersed``
     - as ``clean`` with D·L = 0 and every other impairment, realization
       included, unchanged
   * - ``received``
     - ``clean`` plus noise
   * - ``lanes``, ``lanes_ideal``
     - the four real lanes before the ADC, with and without the front-end
       impairments
   * - ``phase_tx``, ``phase_lo``
     - the two laser phases

Floating-point chain
--------------------

The front end removes the mean of each lane, advances each lane by its known
skew in the frequency domain, and makes I and Q of each polarization
orthogonal by Gram-Schmidt:

.. code-block:: text

   I' = a·I        Q' = b·Q + c·I
   a = g/sqrt(Pi)  b = g/sqrt(Pq − Piq²/Pi)  c = −b·Piq/Pi

with the second moments Pi, Pq and Piq of the record and g the output rms
(by default that of I).

The CD compensation is an overlap-save filter with the framing of the block.
Block ``b`` holds input samples 10·P·b − overlap to 10·P·b + 10·P − 1, with
samples before the first counted as zero. It is transformed with numpy.fft,
multiplied by ``A(k − δ)·exp(−j2π·β·(k − δ)²)`` with ``k`` the centred bin
index (bin N/2 taken as −N/2), and transformed back. The middle 10·P samples
are kept, so output sample ``m`` corresponds to input sample
``m − overlap/2``. The dispersion in turns per bin² is
β = D·L·λ²·fs²/(2·c·N²), or the register product ``CD_VALUE·CD_SCALE·2^−52``
where a test compares with the block.

A is the receive matched filter of the CD coefficient row (CD compensation,
Receive matched filter), evaluated in double precision at the distance
u = |k − δ|·fs/(N·Rs) in symbol rates: 1 up to u = 0.45,
``cos(5π·(u − 0.45))`` up to 0.55 and 0 beyond. It is the square root of the
raised-cosine taper of the transmit pulse, so the chain sees a raised-cosine
pulse with its zero crossings at the symbol instants. The float chain takes
δ as the exact offset in bins, not rounded to a bin, and uses no table and
no lane classes. The filter is applied only where a test asks for it
(``matched=True``), and the tests of the dispersion alone leave it out. The
equalizer of the float chain starts from the centre spike, as the block
does.

The bit error rate of Gray QPSK over AWGN is ``Q(sqrt(Es/N0))`` per
polarization, and that of Gray 16QAM is
``(3·Q(1/σ) + 2·Q(3/σ) − Q(5/σ))/4`` with σ = sqrt(5/(Es/N0)). A measured rate
agrees with theory when the theory lies in the two-sided Clopper-Pearson
interval of the count at the stated confidence.

Self-tests
----------

``dv/tests/test_channel.py`` checks the generator and the chain against
closed forms. It runs in pure Python in about 20 s.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - Check
     - Bound
   * - ``test_esn0_matches_request``
     - Es/N0 measured after the matched filter against the request, QPSK and
       16QAM at 6, 12 and 18 dB
     - 0.06 dB, five standard deviations of the estimate from 131,072
       symbols
   * - ``test_symbols_unit_energy_and_gray``, ``test_llr_word_order``
     - the bit-to-level map of the LLR word, unit energy, X then Y symbol
       order of a word
     - exact
   * - ``test_awgn_ber_matches_theory``
     - hard-decision BER after the matched filter against theory, QPSK at 7
       and 10 dB, 16QAM at 14 dB
     - 99.9 % Clopper-Pearson interval
   * - ``test_binomial_interval_closed_form``
     - interval ends against the binomial tail probabilities
     - 10^−9
   * - ``test_rrc_waveform_is_closed_form_pulse_train``
     - transmit waveform against the closed-form RRC pulse train
     - 10^−3 peak
   * - ``test_rrc_spectrum``
     - 0.5 GHz band averages of the periodogram against 2·RC(f), nothing
       beyond 17.6 GHz, unit power
     - 10 % per band, 10^−20
   * - ``test_cd_sign_blue_arrives_first``
     - delay of bands at ±8 GHz after 25,000 ps/nm against the group delay
       −D·L·λ²·f/c, so higher frequencies arrive first for D > 0
     - 2 samples of 103
   * - ``test_cd_removed_by_overlap_save``
     - channel CD removed by the float overlap-save filter, against
       ``undispersed``; the wrong sign doubles it
     - see below
   * - ``test_cd_recentred_on_frequency_offset``
     - 25,000 ps/nm with ±3 GHz offset, compensated with δ equal to the
       offset in bins (96 at N = 2048), with the opposite sign and with
       δ = 0, in band
     - below −35 dB with the right δ, above 0 dB otherwise
   * - ``test_matched_filter_table_edges``
     - the first and last bin distances with ``0 < T < 1024`` for
       T = round(1024·A), and the number of lanes that the taper reaches for
       |δ| ≤ 3·N/64, against the table of the specification; A² against the
       raised-cosine taper
     - exact; 10^−12
   * - ``test_matched_cd_response_is_matched_filter``
     - channel CD removed by the float overlap-save filter with A, against
       ``undispersed`` through the matched filter of the whole record
       centred on the offset: 5,300 ps/nm at N = 256 with 0 and −3 GHz,
       ±25,000 ps/nm at N = 2048 with ±3 GHz, δ the offset in bins; and with
       δ = 0 at ±3 GHz
     - below −35 dB (N = 256) and −50 dB (N = 2048) with the right δ, above
       −15 dB with δ = 0
   * - ``test_overlap_save_framing``
     - identity and pure-delay responses through the framing
     - 10^−8
   * - ``test_cd_beta_matches_scale_register``
     - β per ps/nm against the ``CD_SCALE`` reset value
     - rounding
   * - ``test_sampling_phase_places_symbols``
     - symbols recovered at samples 2k + τ_s by the matched filter and an
       advance of τ_s, from ``transmitted`` and from ``clean``, for τ_s of
       0, 0.6, 1.3 and 1.95
     - 10^−9
   * - ``test_random_sampling_phase_is_uniform``
     - 400 drawn sampling phases lie in [0, 2) and pass a Kolmogorov-Smirnov
       test for the uniform distribution
     - p > 10^−3
   * - ``test_dgd_delays_principal_states``, ``test_polarization_rotation_is_unitary_and_turns``
     - DGD as ±τ/2 delays, unitary Jones matrices, rotation rate
     - 10^−9
   * - ``test_frequency_offset``
     - phase slope of ``clean`` against ``transmitted`` at 3 GHz
     - 1 kHz
   * - ``test_phase_step``
     - phase of ``clean`` against ``transmitted`` after steps of +π/2 and
       −π/4
     - 10^−9
   * - ``test_phase_noise_variance_growth``
     - variance of phase increments at lags 1, 16 and 256 against
       2π·Δν·lag/fs per laser and twice that for the received field
     - five standard deviations of the estimate
   * - ``test_frontend_impairments_undone_by_gram_schmidt``
     - DC, skew, IQ gain and phase imbalance removed by the float front end,
       against ``lanes_ideal``; firmware coefficients orthogonalize exactly
     - −35 dB corrected, above −20 dB uncorrected
   * - ``test_adc_format_and_clipping``, ``test_reference_channel_fields``
     - int8 words, rounding, clipping, lane order, ``s_adc_data`` packing,
       reference channel fields
     - exact

The overlap-save filter cannot remove the dispersion exactly, because the
quadratic-phase response is not band-limited in time and the edges of its
Fresnel ringing fall outside the kept window. The error of the float chain
against ``undispersed`` with the full band used is the floor that every
CD test inherits:

.. list-table::
   :header-rows: 1

   * - Size
     - Overlap
     - D·L whose spread fills the overlap
     - D·L used
     - Float error
     - Bound
   * - P = 16, N = 256
     - 96
     - 5,317 ps/nm
     - 5,300 ps/nm
     - −25.2 dB
     - −23 dB
   * - P = 160, N = 2048
     - 448
     - 24,815 ps/nm
     - ±25,000 ps/nm
     - −35.1 dB
     - −33 dB

With the wrong sign the error is about +2.8 dB at both sizes, because the
doubled dispersion leaves a signal nearly uncorrelated with the reference,
and the test requires more than 0 dB.

With the matched filter in the response the floor is far lower, because A
tapers the band edges, whose delays are the ends of the CD response, so the
filtered response is shorter than the overlap. Against the matched filter of
``undispersed`` the whole error is −37.3 dB at N = 256 and 5,300 ps/nm
(0 and ±3 GHz) and −56.5 dB at N = 2048 and 25,000 ps/nm (−56.3 dB at
−25,000 ps/nm), the same at 0 and ±3 GHz when δ follows the offset. The
dispersion alone against the same reference gives −20.4 dB and −22.5 dB.

Top-level tests
---------------

``dv/tests/test_top_channel.py`` runs the cocotb module
``dv/tests/tb_top_channel.py`` on ``dsc_top`` with the harness of
``dv/dsc_tb/env.py``. Each test builds the reduced size (P = 16, N = 256) by
default, and a full-size variant (P = 160, N = 2048) is marked slow. The
reduced size is tested at 5,300 ps/nm, the largest D·L whose spread fits its
overlap of 96 samples, rounded down to 100 ps/nm, and the full size at the
required 25,000 ps/nm. Every test starts from random initial state with the
assertions compiled in.

CD words are collected on the ticks of ``u_cd`` while ``m_cd_valid`` is set,
and the k-th word collected is CD word k. Blocks are cut at the words marked
by ``m_cd_first``, which must fall every ten words from word 0. CD output
sample ``m`` is compared with input sample ``m − overlap/2``. The front end
is at its reset values in the CD tests, so an FE sample is twice the ADC
code, and the transform pair has unity gain, so a CD sample is in FE LSB.

Errors marked in band are taken after both signals are limited to
``|f| ≤ 18 GHz`` over the compared segment, because noise outside the occupied
band is removed by the later filters and would otherwise dominate. Gains are
exact except in the front-end test, where the Gram-Schmidt correction sets
the output power and the error is taken after the best real gain per
polarization.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus and check
     - Bound and its derivation
   * - ``cd_sign``
     - QPSK with the fibre D·L, 20 ps DGD, rotating and random polarization
       and a random sampling phase, no noise, frequency offset or phase noise
       (they do not commute with the dispersion, so the undispersed reference
       would not be the right target); random ADC gaps. ``CD_VALUE`` = +D is
       committed first and −D about 14 blocks later. The CD words of the
       blocks of each setting are compared in band with ``undispersed``.
     - +D below −30 dB (reduced) or −36 dB (full). The float chain on the
       same ADC words gives −34.6 dB and −40.8 dB (overlap-save floor and
       ADC quantization), the fixed-point CD adds about −47 dB in band, and
       about 4.5 dB is margin. −D above 0 dB, because the doubled dispersion
       leaves a signal almost uncorrelated with the reference (+2.7 dB in
       the float chain).
   * - ``cd_against_float``
     - the reference channel at the tested D·L with Es/N0 = 15 dB and burst
       ADC gaps; ``CD_VALUE`` = +D committed at the start, so the blocks
       before the commit run with a unit response. Every CD word is checked
       against the float overlap-save filter of the same FE samples, with
       β = ``CD_VALUE·CD_SCALE·2^−52`` of the block's committed set. The
       front-end words are checked to be exactly twice the ADC codes.
     - per component: rms 0.5 LSB, peak 2.5 LSB. The stated quantizations
       give error variances of 0.035 LSB² from the forward transform (its
       0.5 to 0.75 output LSB² of rounding and twiddles, divided by N/4^SI =
       16 or 32), 0.014 from the H multiply and the 11-bit phase and 12-bit
       coefficient, 0.015 to 0.019 from the inverse before its output step,
       and 0.083 from the output step, so σ = 0.38 LSB. The peak is 7σ of
       the part before the output step plus its half LSB, rounded up.
   * - ``frontend_correction``
     - the reference channel at the tested D·L, Es/N0 = 20 dB, DC offsets
       of 6, −4, 3 and −5 LSB, lane skews of 6, −4, 3 and −5 thirty-seconds
       of a sample, IQ gain 1.12 and 0.9 and IQ phase 6° and −5° (X, Y).
       Firmware writes the skew codes −32·τ, enables DC removal
       (``DC_SHIFT`` = 5) and skew, and commits. After the first
       ``STAT_DONE`` of a 1024-word window it reads ``FE_STAT_*``, computes
       a, b and c as ``frontend.rst`` gives them (unchanged total power,
       rounded to 2^−14), writes ``FE_IQ_*``, enables IQ correction with
       ``DC_SHIFT`` = 8 and commits. The statistics are checked against the
       float chain on the same subset of samples, the FE bus epoch must
       change at the latch point, and the FE output is compared in band
       with ``lanes_ideal``.
     - statistics within 2 % of sqrt(Pi·Pq). Before the IQ correction above
       −25 dB (the imbalance alone gives about −19 dB). After it, and three
       DC time constants of 256 words, below −30 dB: ADC quantization
       −43.5 dB, DC estimate wander −39 dB, Gram-Schmidt statistics over
       16,384 samples −42 dB and the 5-tap skew FIR about −44 dB at these
       codes sum to −35.6 dB, and 5.6 dB is margin.

Results
-------

The self-tests pass (``python3 -m pytest dv/tests/test_channel.py``, 41
tests, about 20 s on two workers). The top-level tests gave these figures with seed 1 and
assertions compiled in, before the matched filter moved into the CD
coefficient row. They have not been run with it.

.. list-table::
   :header-rows: 1

   * - Test
     - Size
     - Measured
     - Bound
   * - ``cd_sign``, +D
     - 16/256
     - −34.4 dB
     - below −30 dB
   * - ``cd_sign``, −D
     - 16/256
     - +2.7 dB
     - above 0 dB
   * - ``cd_against_float``
     - 16/256
     - peak 1.25 LSB, rms 0.383 LSB
     - 2.5 LSB, 0.5 LSB
   * - ``frontend_correction``, before and after
     - 16/256
     - −19.4 dB, −33.9 dB
     - above −25 dB, below −30 dB
   * - ``cd_sign``, +D
     - 160/2048
     - −39.9 dB
     - below −36 dB
   * - ``cd_sign``, −D
     - 160/2048
     - +2.9 dB
     - above 0 dB
   * - ``cd_against_float``
     - 160/2048
     - peak 1.55 LSB, rms 0.378 LSB
     - 2.5 LSB, 0.5 LSB
   * - ``frontend_correction``, before and after
     - 160/2048
     - −20.3 dB, −39.1 dB
     - above −25 dB, below −30 dB

The three tests of one size share one build and one simulation. At the
reduced size the build takes about four minutes and the simulation about
20 s. The full size is marked slow (``python3 -m pytest -m slow
dv/tests/test_top_channel.py``); its build takes about twelve minutes and its
simulation about two.
