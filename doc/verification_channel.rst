Channel model and floating-point chain
======================================

The channel generator (``dv/dsc_model/channel.py``) produces the ADC words of
the reference channel, and the floating-point chain
(``dv/dsc_model/floatchain.py``) processes them in double precision with the
algorithms of the block and none of its decimations. Both are written from
the specification and the formulas below. The generator keeps the transmitted
bits and symbols and noiseless references, so a test can measure the error
at any point of the chain.

Channel model
-------------

A record is W words of P samples per lane at fs = 64 GSa/s, two samples per
symbol at Rs = 32 GBd. It is computed with guard symbols at each end, which
are cut away, so it is a linear segment of an endless signal. With no guard it
is exactly periodic, which the self-tests use for closed forms. Frequency
steps use the convention of ``numpy.fft``. The impairments are applied in the
order of the link, and each is off at its zero value.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Step
     - Model
     - Parameter
     - Reference channel
   * - symbols
     - random bits per polarization, Gray mapped as in the LLR word, unit
       mean energy
     - ``modulation``
     - QPSK or 16QAM
   * - pulse
     - root-raised cosine ``H_tx(f) = 2·sqrt(RC(f))``, so the sample power is
       1 and ``sqrt(RC(f))`` returns the symbol at its instant
     - ``rolloff``
     - 0.1
   * - transmit laser
     - Wiener phase, increments of variance 2π·Δν/fs
     - ``linewidth_hz``
     - 100 kHz
   * - dispersion
     - ``exp(+j·π·D·L·λ²·f²/c)``, λ = 1550 nm, D·L in ps/nm
     - ``cd_ps_nm``
     - 25,000
   * - sampling phase
     - delay of τ_s samples, uniform in [0, 2) when not given
     - ``sampling_phase``
     - random
   * - polarization
     - Haar-random unitary before and after the DGD
     - ``random_polarization``
     - on
   * - DGD
     - ``diag(exp(−jπ·f·τ), exp(+jπ·f·τ))``
     - ``dgd_ps``
     - 20 ps
   * - rotation
     - Jones rotation by θ0 + ω·t
     - ``rotation_rad_s``
     - 50 krad/s
   * - local oscillator
     - ``exp(j(2π·Δf·t − φ_lo))``, a second Wiener process
     - ``freq_offset_hz``
     - 150 MHz, up to ±3 GHz
   * - phase steps
     - the phase steps by a given angle from a given sample on
     - ``phase_steps``
     - none
   * - noise
     - circular Gaussian of variance 2/(Es/N0) per sample
     - ``esn0_db``
     - per test
   * - IQ imbalance
     - ``Q = g·(Im(s)·cos φ − Re(s)·sin φ)`` per polarization
     - ``iq_gain``, ``iq_phase_deg``
     - off
   * - lane skew
     - fractional delay of each real lane
     - ``skew_samples``
     - off
   * - ADC
     - lane times 128/(k·√½) plus the DC offset, rounded (ties up) and
       clipped to −128 to 127
     - ``adc_clip_rms`` (k), ``dc_offset_lsb``
     - k = 4, no offset

With k = 4 a lane has 32 LSB rms. Noise of variance σ² per sample leaves σ²/2
after the matched filter, so the ratio at the symbol instants is exactly
Es/N0 = 2/σ². The transmit laser's phase noise passes the fibre and the local
oscillator's does not, so equalization-enhanced phase noise appears as in a
link. The generator returns the ADC words (W, 4, P) in the lane order XI, XQ,
YI, YQ, the bits and symbols (symbol k at sample 2k + τ_s), and the references
``transmitted``, ``clean`` (before noise and front end), ``undispersed``
(``clean`` with D·L = 0 and the same realization), ``received``, ``lanes``,
``lanes_ideal`` and the two laser phases.

Floating-point chain
--------------------

The front end removes the mean of each lane, advances each lane by its known
skew, and orthogonalizes I and Q by Gram-Schmidt (I' = a·I, Q' = b·Q + c·I
with a = g/sqrt(Pi), b = g/sqrt(Pq − Piq²/Pi), c = −b·Piq/Pi). The CD
compensation is an overlap-save filter with the framing of the block: block b
holds input samples 10·P·b − OVL to 10·P·b + 10·P − 1, is multiplied by
``A(k − δ)·exp(−j2π·β·(k − δ)²)`` with k the centred bin, and keeps the middle
10·P samples. β is D·L·λ²·fs²/(2·c·N²), or ``CD_VALUE·CD_SCALE·2^−52`` where
a test compares with the block. A is the receive matched filter of CD
compensation, Receive matched filter, evaluated in double precision with δ the
exact offset in bins, no table and no lane classes, and only where a test asks
for it. The equalizer of the float chain starts from the centre spike, as the
block does.

The bit error rate of Gray QPSK is Q(sqrt(Es/N0)) per polarization, and that
of Gray 16QAM (3·Q(1/σ) + 2·Q(3/σ) − Q(5/σ))/4 with σ = sqrt(5/(Es/N0)). A
measured rate agrees with theory when theory lies in the two-sided
Clopper-Pearson interval of the count at the stated confidence.

Self-tests
----------

``test_channel.py`` checks the generator and the float chain against closed
forms in pure Python.

.. list-table::
   :header-rows: 1
   :widths: 36 44 20

   * - Test
     - Check
     - Bound
   * - ``test_esn0_matches_request``
     - Es/N0 after the matched filter, QPSK and 16QAM at 6, 12 and 18 dB
     - 0.06 dB (5σ)
   * - ``test_symbols_unit_energy_and_gray``, ``test_llr_word_order``
     - bit-to-level map, unit energy, X then Y order
     - exact
   * - ``test_awgn_ber_matches_theory``
     - hard decisions against theory, QPSK at 7 and 10 dB, 16QAM at 14 dB
     - 99.9 % interval
   * - ``test_binomial_interval_closed_form``
     - interval ends against the binomial tails
     - 10⁻⁹
   * - ``test_rrc_waveform_is_closed_form_pulse_train``,
       ``test_rrc_spectrum``
     - pulse train and 0.5 GHz band averages of the periodogram against
       2·RC(f)
     - 10⁻³ peak, 10 % per band
   * - ``test_cd_sign_blue_arrives_first``
     - delay of bands at ±8 GHz against −D·L·λ²·f/c
     - 2 samples
   * - ``test_cd_removed_by_overlap_save``
     - channel CD removed by the float filter against ``undispersed``, and
       doubled by the wrong sign
     - table below
   * - ``test_cd_recentred_on_frequency_offset``
     - 25,000 ps/nm at ±3 GHz compensated with δ = ±96 bins, with the
       opposite sign and with δ = 0
     - below −35 dB with the right δ, above 0 dB otherwise
   * - ``test_matched_filter_table_edges``
     - first and last bin distances with 0 < T < 1024, lane count for
       δ within ±3·N/64, A² against the raised-cosine taper
     - exact, 10⁻¹²
   * - ``test_matched_cd_response_is_matched_filter``
     - CD removed with A against ``undispersed`` through the matched filter
       centred on the offset, 5,300 ps/nm at N = 256 and ±25,000 ps/nm at
       N = 2048, at 0 and ±3 GHz
     - below −35 dB (N = 256) and −50 dB (N = 2048); above −15 dB with
       δ = 0
   * - ``test_overlap_save_framing``
     - identity and pure delays through the framing
     - 10⁻⁸
   * - ``test_cd_beta_matches_scale_register``
     - β per ps/nm against the ``CD_SCALE`` reset value
     - rounding
   * - ``test_sampling_phase_places_symbols``,
       ``test_random_sampling_phase_is_uniform``
     - symbols at 2k + τ_s; drawn phases uniform (Kolmogorov-Smirnov)
     - 10⁻⁹; p > 10⁻³
   * - ``test_dgd_delays_principal_states``,
       ``test_polarization_rotation_is_unitary_and_turns``
     - DGD as ±τ/2 delays, unitary Jones matrices, rotation rate
     - 10⁻⁹
   * - ``test_frequency_offset``, ``test_phase_step``
     - phase slope at 3 GHz; steps of +π/2 and −π/4
     - 1 kHz; 10⁻⁹
   * - ``test_phase_noise_variance_growth``
     - phase increment variance at lags 1, 16 and 256 against 2π·Δν·lag/fs
     - 5σ
   * - ``test_frontend_impairments_undone_by_gram_schmidt``
     - DC, skew and IQ imbalance removed against ``lanes_ideal``
     - −35 dB corrected, above −20 dB uncorrected
   * - ``test_adc_format_and_clipping``, ``test_reference_channel_fields``
     - int8 words, rounding, clipping, lane order and packing
     - exact

The overlap-save filter cannot remove the dispersion exactly, because the
quadratic-phase response is not band-limited in time. Without the matched
filter the error against ``undispersed`` is the floor below. With the wrong
sign it is about +2.8 dB at both sizes.

.. list-table::
   :header-rows: 1

   * - Size
     - Overlap
     - D·L whose spread fills it
     - D·L used
     - Error without A
     - Bound
     - Error with A
   * - 16/256
     - 96
     - 5,317 ps/nm
     - 5,300 ps/nm
     - −25.2 dB
     - −23 dB
     - −37.3 dB
   * - 160/2048
     - 448
     - 24,815 ps/nm
     - ±25,000 ps/nm
     - −35.1 dB
     - −33 dB
     - −56.5 dB

With A the reference is ``undispersed`` through the matched filter. A tapers
the band edges, whose delays are the ends of the CD response, so the filtered
response is shorter than the overlap.

Top-level tests
---------------

``test_top_channel.py`` runs ``tb_top_channel`` on ``dsc_top`` at 16/256 in
``make test`` and at 160/2048 in ``make test-slow``, with 5,300 ps/nm at the
reduced size (the largest D·L whose spread fits its overlap, rounded down to
100 ps/nm) and 25,000 ps/nm at full size. The three cases of one size share
one build and one simulation. CD word k is the k-th word on the CD bus, blocks
are cut at ``m_cd_first``, and CD output sample m is compared with input
sample m − OVL/2. With the front end at reset an FE sample is twice the ADC
code, and the transforms have unity gain. In-band errors are taken after both
signals are limited to ±18 GHz, and every reference carries the matched
filter centred on δ.

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - Case
     - Stimulus and check
     - Bound
   * - ``cd_sign``
     - QPSK with the fibre D·L, 20 ps DGD, rotating and random
       polarization, random sampling phase, no noise, offset or phase noise
       (they do not commute with the dispersion), random gaps. ``CD_VALUE``
       +D is committed, then −D about 14 blocks later, and the CD words of
       each setting are compared in band with ``undispersed``.
     - +D below −30 dB (reduced) or −36 dB (full); −D above 0 dB
   * - ``cd_against_float``
     - the reference channel at Es/N0 = 15 dB with burst gaps; every CD word
       against the float overlap-save filter of the same FE samples with β
       of the block's committed set; FE words exactly twice the ADC codes
     - per component rms 0.5 LSB, peak 2.5 LSB. The stated quantizations
       give σ = 0.38 LSB (forward transform 0.035 LSB², H multiply 0.014,
       inverse 0.015 to 0.019, output step 0.083), and the peak is 7σ of the
       part before the output step plus its half LSB.
   * - ``frontend_correction``
     - Es/N0 = 20 dB with DC offsets, lane skews and IQ imbalance. Firmware
       enables DC removal and skew, reads ``FE_STAT_*`` after the first
       statistics window, computes a, b and c as Front end, IQ correction
       gives them, writes ``FE_IQ_*`` and commits; the FE output is compared
       in band with ``lanes_ideal`` after the best real gain.
     - statistics within 2 % of sqrt(Pi·Pq); before the correction above
       −25 dB, after it below −30 dB (ADC quantization, DC wander, statistics
       and skew FIR sum to −35.6 dB)

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 16 30 24

   * - Figure
     - Size
     - Value
     - Bound
   * - ``test_channel.py``
     - ---
     - 41 tests pass
     - ---
   * - ``cd_sign`` +D, bit-accurate model on the same ADC words
     - 16/256; 160/2048
     - −36.9 dB; −41.5 dB
     - −30 dB; −36 dB
   * - ``cd_against_float``, bit-accurate model, peak / rms
     - 16/256; 160/2048
     - 1.16 / 0.37 LSB; 1.40 / 0.37 LSB
     - 2.5 / 0.5 LSB
   * - ``frontend_correction``, before and after
     - 16/256; 160/2048
     - −19.4 and −33.9 dB; −20.3 and −39.1 dB
     - above −25 dB, below −30 dB

The model figures were taken with the matched filter in the CD coefficients,
and the three RTL cases pass at 16/256 in ``make test``. The
``frontend_correction`` figures are from the RTL before the matched filter,
which does not change the front end. The full size has not run on the present
RTL.
