Grenaa-SIC design review
========================

The plan of the block was reviewed before design work by reviewers who had
only the requirements and the plan, and later once more on the plan as
fixed. The plan of the second pass with soft-symbol cancellation (op SOFT,
release 1.1) had its own review in the same way, which hunted ordinary
operation, limits and errors, and the budgets at once (DR-12 to DR-16).
The specification of the pass was then reviewed once by working cases
through it, by a reviewer who had no part in writing it (DR-17 to DR-22).
Release 1.2 builds the filter of op SOFT from the priors, and its plan
was reviewed once more in the same way (DR-23 to DR-27). The inverse
engine's factorization order by the stored diagonal had a review of its
own in the same way (DR-28 to DR-31). Every finding
came with a concrete failing case, and the plan, or for DR-17 to DR-22
the specification, was changed for each one. The last
column names the case or run that would fail without the fix, with the
make target that runs it. The cases are those of the case generator
(``python3 -m gsic_model.cases --list``, run in dv/model).

.. list-table::
   :header-rows: 1
   :widths: 6 32 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - 64x4 over 273 PRBs with one full/free flag for the whole z fill
       group: the array idles 16 cycles per group while the sic empties
       it, and 2,457 groups at 80 cycles take 196,560 cycles, over the
       192,000-cycle budget. The reorder buffer has the same shape.
     - high
     - The z fill group and the reorder buffer are handed over slot by
       slot, and a short FIFO decouples the array's output.
     - sic_64x4_p273 and mmse_64x4_p273 with their cycle counts checked,
       plus rated_64x16_p51 and rated_64x8_p106 (``make test``)
   * - DR-2
     - SIC at L = 4 with P diagonals 0.30, 0.10, 0.20, 0.25: stage 0
       picks layer 1, but row 0 of S in permuted coordinates needs the
       order of layers 0, 2 and 3, which later downdates decide.
     - high
     - Each stage's filter row is parked in the zeroed row of the P
       working matrix, and one placement pass writes S after the last
       stage. The Gram store is released only after that pass.
     - order_change_l4, order_change_l8: channels chosen so that a
       downdate changes the order of the remaining layers (``make test``)
   * - DR-3
     - MMSE at L = 4: stage 3 needs positions 0 to 2 of its filter row,
       and the strict lower triangle had no room for them, so every MMSE
       job with two or more layers was wrong.
     - high
     - In MMSE the strict lower triangle holds the leading positions of
       each filter row, so S is the full filter matrix.
     - mmse_l2, mmse_64x4_p1, mmse_l16 (``make test``)
   * - DR-4
     - 64x16 16-QAM: the decision (3 + j)/sqrt(10) was taken as the odd
       integer 3 + j and multiplied by the raw Gram column, so 3.16 times
       the interference was subtracted and every SIC job failed on BER.
     - high
     - The sic works on the odd-integer grid. The filter row carries
       sqrt(N)/mu and the Gram column 1/sqrt(N) of the stage's layer.
     - ``make accuracy`` (BER against double precision), and the SIC
       cases at every modulation: mod_mix_64x4, mod_mix_64x16,
       mod_each_sic_64x2 (``make test``)
   * - DR-5
     - ant = 16 with y = 0x200000: PRB 5 of symbol 0 starts at 0x200F00
       and a fixed 4-beat burst crosses 0x201000. The same happens to H
       at layers = 3 with h_stride = 768 and to any y aligned to 128 but
       not 512 bytes, and fixed bursts read past the end of a 6-beat
       chunk.
     - high
     - Every chunk is cut into bursts of 1 to 4 beats that end at the
       chunk's end and at each 4 KB boundary.
     - dr5_ant16_y, dr5_layers3_h, with the memory model failing any
       burst that crosses 4 KB or reads outside the declared regions
       (``make test``)
   * - DR-6
     - Tags 7 (SIC), 8 (MMSE) and the ant = 48 descriptor: validated
       during job 8, the rejected one completed at once, so completions
       landed 7, 9, 8, and with one free slot it took job 8's slot.
     - high
     - A rejected descriptor becomes a job that completes when it is the
       oldest, and every job reserves its completion slot when it starts.
     - req_sequence (reduced to 4 and 6 PRBs) and req_sequence_full on a
       two-slot completion ring (``make test``)
   * - DR-7
     - The completion head advanced and the interrupt rose before the
       completion write's response, so a handler could read a slot that
       had not landed.
     - medium
     - The head and the interrupt follow the completion write's OKAY. An
       error response halts the queue and reports a fault.
     - err_cpl_write (SLVERR, 400-cycle B latency, interrupt-driven
       firmware), back_to_back (``make test``)
   * - DR-8
     - layers = 2 with identical channels and sigma2 of 1 LSB: with the
       exponent taken from G alone, sigma2 shifted to zero, a pivot went
       negative and the LLRs saturated. An all-zero channel at layers = 1
       left the exponent undefined.
     - high
     - The exponent comes from the largest diagonal of G + sigma2 I, the
       shifted sigma2 is at least one LSB, pivots are clamped to at least
       it, mu is clamped to at least zero, and a flagged stage gets an LLR
       scale of zero.
     - ident_sigma_small, ident_sigma_typical, zero_ch_l1, zero_ch_l16
       (``make test``), corner runs of ``make accuracy``
   * - DR-9
     - rst_n pulsed in mid-job with 64 read beats outstanding: the stale
       beats came back after reset and were taken as the next descriptor,
       and stale B responses were counted for the new job.
     - high
     - rst_n is the ARESETn of both AXI ports, so the memory side is reset
       with the block. The queue reset drains all outstanding traffic
       before it reports IDLE.
     - reset_mid_job (doorbell in the first cycle after reset),
       qreset_mid_job (``make test``)
   * - DR-10
     - gsic_llr read the modulation and SINR from the single-port S(p)
       while the sic read its rows, and S(p) was freed while gsic_llr
       still demapped the last group.
     - medium
     - The per-stage scalars are copied at each PRB start into a bank
       indexed by layer, double-buffered with the reorder halves.
     - mod_mix_64x4: four modulations over 20 PRB boundaries (``make
       test``)
   * - DR-11
     - An SLVERR on H of PRB p+1 set the cut at PRB p+1, and a later
       SLVERR on a y beat of PRB p was ignored, so LLRs were written from
       bad data.
     - medium
     - The lowest cut so far wins, and data at or past it is dropped.
     - err_rd_dr11 (``make test``), test_lowest_cut_wins_dr11
       (``make test-model``)
   * - R2-1
     - Two QPSK layers with identical channels: after the downdate the
       second layer's SINR assumes perfect cancellation, so its LLRs leave
       at full confidence although about a quarter of them are wrong.
     - high
     - The SINR used for the LLRs of a layer whose diagonal a downdate cut
       by more than half is capped at that stage's own SINR. Ordering and
       filter rows do not change. The numerics specification gives the
       exact rule.
     - ident_sigma_typical, ident_sigma_small (``make test``), corner
       runs of ``make accuracy``
   * - R2-2
     - The saturation flag erased the strongest layers: an overflowing
       1/p_kk or SINR reciprocal zeroed the LLRs of a layer that was
       simply very good.
     - high
     - c = 0 only when mu is zero or 1/mu overflows. An overflowing 1/p_kk
       or SINR reciprocal keeps the largest SINR code and no flag.
     - zero_user_l16 (``make test``), test_saturation_flag_keeps_strong_layers
       (``make test-model``)
   * - R2-3
     - The queue reset left the ring indices, the phase and the waiting
       jobs undefined, so the first completion after it could land in any
       slot with any phase.
     - high
     - A queue reset discards the running, prefetched and waiting jobs,
       zeroes every ring index and restores the initial phase. Firmware
       zeroes the completion ring before the next doorbell.
     - qreset_mid_job, err_cpl_write (``make test``),
       test_completion_write_error_halts_until_queue_reset
       (``make test-model``)
   * - DR-12
     - 64x16 16-QAM, op SOFT, priors at plus or minus 127: the grid value
       of the soft symbol (3 + j for a point at (3 + j)/sqrt(10)) was added
       to z, whose symbols have unit energy, so every layer's residual grew
       by sqrt(10) - 1 (2.16 times, 12 times at 256-QAM), and part of each
       layer's own prior leaked into its estimate, so its LLRs were no
       longer extrinsic. The all-zero-prior test cannot see it.
     - high
     - ztilde takes sigma2 times the unit-energy soft symbol, through the
       per-PRB constants K_m = sigma2' / sqrt(N), and only the correction
       uses the grid value.
     - soft_perfect_mod_mix_64x4 and
       soft_perfect_64x16, SOFT jobs with perfect priors at every
       modulation, bit-exact against the model (``make test``), and
       test_soft_extrinsic, which fails when the estimates of a layer
       depend on its own priors, as they do under this fault at every
       modulation (``make test-model``). The perfect-prior BER target of
       ``make accuracy`` does not cover it, because a double-precision
       model found that the fault still beats the MMSE op in BER at 64x16
       16-QAM and at QPSK (it loses at 64x8 64-QAM, at 256-QAM and on
       loaded channels)
   * - DR-13
     - 64x16 with every layer 64-QAM, op SOFT: one chunk's priors are 12 x
       16 x 6 = 1,152 bytes, 9 beats or more. With priors ordered per y
       chunk and an 8-beat buffer, beat 8 waits for room, room waits for
       z and z waits for the chunk's y, so the job hangs at its first
       chunk.
     - high
     - The order rule is per y burst: a y burst waits only until every
       prior beat of its own REs is requested, and priors otherwise run
       on their own lead into reserved room. At most 1,024 bytes of
       priors belong to one y burst, so 12 beats always leave room for
       the next prior burst.
     - soft_chunk_64x16_q64,
       soft_chunk_64x16_q256 and soft_chunk_16x16_q256 (16 antennas,
       y and priors next to 4 KB boundaries), chunk priors larger than
       the buffer, with the cycle watchdog on (``make test``)
   * - DR-14
     - 64x8, 106 PRBs, every layer 256-QAM, op SOFT: 8 prior bytes a
       cycle instead of the example job's 6. An 8-beat buffer left a y
       lead of about 64 cycles against 100 of latency, so each 96-cycle
       chunk took at least 164 cycles, 208,600 in all without
       backpressure. 64x4 at all 256-QAM also missed 192,000.
     - high
     - The prior lead covers the y lead: 12 beats of prior buffer at
       RD_LEAD 160, with the two beats being unpacked in gsic_soft's
       registers, keep 10 beats (160 cycles at 8 bytes a cycle) of priors
       requested ahead once the next beat has landed, and never fewer
       than 9.
     - soft_rated_64x16_p51,
       soft_rated_64x8_p106 and soft_rated_64x4_p273 at the example
       modulations and as _q256 with every layer 256-QAM, with 100-cycle
       latency and 20% backpressure, each checked against 192,000 cycles
       (``make test``)
   * - DR-15
     - RAM: the prior buffer, the soft symbols in the z fill group, the
       soft symbols of the circulating group (the fill slot is rewritten
       once pass 0 takes it) and the weights of PRB p (kept while P of
       p+1 is rebuilt) did not fit the plan's total.
     - high
     - Re-totalled from the measured 144,160 bits: prior buffer 12,288
       and soft symbols 3,072 in RAM wrappers, 159,520 in all. The
       circulating soft symbols (3,072) and the two weight sets (3,936,
       5,280 after DR-19) are flops, and the soft symbol is 6 + 6 bits.
     - ``make synth-count`` on the SOFT
       RTL against 160,000 bits and 300 multipliers, with every new store
       named in the design description
   * - DR-16
     - nsym = 1, 64x4, op SOFT, all-zero priors: each PRB is one group of
       12 REs, and the mean of v over 16 slots was 0.75, so D fell below
       one and the LLR scale passed the MMSE op's. Every short group was
       over-confident.
     - medium
     - A slot without an RE counts as v = 1.
     - soft_zero_nsym1,
       soft_zero_nsym5 and soft_zero_nsym14, whose LLR bytes must equal
       those of the MMSE op on the same slot, and soft_err_prior_midgroup,
       a prior read error in mid-group, bit-exact against the model
       (``make test``)
   * - DR-17
     - SOFT 64x4, every layer 256-QAM, 273 PRBs, an SLVERR on the first y
       beat of RE 1000. The priors run at least 9 beats ahead, so at the
       cut the prior buffer holds about 9 to 12 beats of REs 1000 to about
       1048, and gsic_soft holds the beat of REs 1000 to 1003 and up to
       about 16 queued (RE, layer) entries past the cut. An H error leaves
       the same, because prior beats of PRB p+1 can land before H(p+1).
       Without an error, SOFT with 3 QPSK layers, nsym 1 and one PRB (B =
       6, a 72-byte stream) never uses up its one beat. Nothing cleared
       these priors and gsic_soft's idle was not defined, so the job either
       never ended or the next SOFT job took the old beats as its first
       priors and wrote wrong LLRs with status OK.
     - medium
     - job_start clears the prior buffer with its free and reserved counts
       and all of gsic_soft (beat registers, unpacker, xbar queue, slot
       sums, group scales and holding register), as gsic_rd_land clears
       gsic_rd_ybuf on job_start in release 1.0.1. soft_idle looks only at
       groups that wait for their scales, reciprocals and products in
       flight and unreleased sets, never at unused priors.
     - soft_err_y_then_soft and
       soft_err_h_then_soft, a SOFT job cut by a y or an H error followed
       at once by a SOFT job, both bit-exact against the model, and
       soft_b6_twice, the one-beat job twice back to back (``make test``)
   * - DR-18
     - The three add stages after the array's normalizer moved z_re_done
       three cycles later in every op. At 64x4 the array and the sic are
       balanced, so each of the 2,457 group starts moved by about 3
       cycles, about 7,400 cycles more on the rated SIC and MMSE slots.
       That is still under 192,000 but was not counted, and "the pass
       runs at the MMSE op's rate" hid that the SIC and MMSE counts
       changed.
     - low
     - z_re_done keeps its release 1.0.1 timing, three cycles ahead of the
       write. Pass 0 reads the last slot of a group of c REs c + 1 cycles
       after z_re_done, so the early flag is safe for c of 3 or more, and
       a group of one or two REs, which only a read cut closes, is handed
       over after three cycles without a z_re_done. A flag at the head
       pop would break the 4-RE groups of nsym 3, 7 and 11. The counts of
       release 1.0.1 hold, and no budget changes.
     - dr18_sic_64x4_p273 and
       dr18_mmse_64x4_p273 on the release 1.1 RTL, whose cycle counts must
       stay within 1 % of release 1.0.1's 173,570 and 173,522
       (``make test``), sched_short_group (``make unit-sched``), and a
       gsic_core checker that pass 0 never reads a fill slot whose write
       is still in the add stages
   * - DR-19
     - 16 layers, perfect priors, an ill-conditioned PRB with E = 36460 and
       mu = 94612, one weight of about 0.69 and 14 small ones (wm = 176,
       1, 1, 2, 0, 2, 1, 12, 1, 4, 1, 7, 2, 2, 2 at we = 0). The exact D
       is 0.1252 and the specification's arithmetic gave 0.1641, 31 % too
       large, so the LLR scale came out 24 % low against a claimed fifth
       at most. S8 and wm rounded every small weight to 2\ :sup:`-8` of
       the row's largest, and the 14 roundings added up.
     - low
     - Each weight has its own exponent, so every rounding is relative to
       the weight itself, and the row scale is 1/mu + 1/E, formed with an
       add because mu = 1 - E. Each weight is within 2.2 % of its exact
       value, and D within 0.022 (1 - D) plus small absolute terms, at
       most 17 % of D near 1/8. The weight unit needs three 8 x 8
       multipliers instead of four and no wide one, and the w sets grow to
       5,280 flop bits.
     - test_soft_d_bound, D of the
       bit-accurate model against the exact D on ill-conditioned 16-layer
       PRBs with one dominant weight (``make test-model``), and the
       bit-exact SOFT tests (``make test``)
   * - DR-20
     - gsic_sched took the smaller of the set release counts of gsic_sic
       and gsic_soft, but gsic_soft released sets only in SOFT. In SIC and
       MMSE its count stayed 0, set 0 was never freed, and every SIC or
       MMSE job of 3 or more PRBs hung. The table of changes by unit and
       the text on gsic_sched disagreed.
     - low
     - One rule, stated once: gsic_soft releases a set after the last
       group of its PRB in every op (one cycle after the handoff in SIC
       and MMSE), and gsic_sched takes the smaller count in every op
       without looking at the op.
     - sched_set_release, SIC, MMSE and
       SOFT jobs of four PRBs with each release held back in turn
       (``make unit-sched``), and every SIC and MMSE case of ``make test``
       on the release 1.1 RTL with the cycle watchdog on
   * - DR-21
     - One QPSK layer at nsym 1 (B = 2): one prior beat holds 64 REs, 5.33
       PRBs. fail_prb = prb_first + floor(cut / (12 nsym)) was required,
       but the PRB of an H or y cut comes from the burst's tag, a prior
       beat has no single PRB, and the design did not say how the PRB of
       F(i) is formed without a divide.
     - low
     - At setup a serial divide splits q0 = floor(128 / B) by 12 nsym into
       Qp and Rp. The landing side steps the PRB and the RE within it per
       beat with them and one conditional subtraction, and a prior cut
       takes that PRB.
     - soft_err_prior_b2, one QPSK layer
       at nsym 1 with an SLVERR on prior beat 1 (re_count 64, fail_prb
       prb_first + 5) and, in a second job, on beat 3 (re_count 192,
       fail_prb prb_first + 16) (``make test``)
   * - DR-22
     - In place with a job that does not complete with OK. The interface
       specification's own example with an SLVERR on H of PRB 3 gives
       ERR_RD and re_count 432 and leaves the first 27,648 bytes of the
       prior stream overwritten with the pass's LLRs. A queue reset, rst_n
       or ERR_WR leaves the stream partly overwritten too. Posting the job
       again feeds the detector's own output back as priors and completes
       with OK.
     - low
     - The interface specification says so under In place and in its
       table of requests that meet for op SOFT: firmware must run the
       decoder again or restore the priors from a copy before it posts
       the job again.
     - soft_inplace_err_repost, an
       in-place SOFT job cut by an H error, then posted again after the
       testbench's firmware model has restored the priors, bit-exact
       against the model (``make test``)
   * - DR-23
     - 64x4, 273 PRBs, all 256-QAM. The vbar set of PRB p was freed after
       its placement pass and refilled by the estimate of PRB p + 2 at
       about the start of period p, while gsic_soft still needed PRB p's
       variance estimate for D_k of its groups. The LLR scales then
       depended on read latency.
     - high
     - The estimate of the PRB travels with its coefficient set: gsic_soft
       copies vc_j into a per-set copy when the vbar set is freed, so the
       set can be freed early.
     - soft_vbar_per_prb, SOFT at 64x4 with a prior quality that changes
       from PRB to PRB, read latency drawn from 80 to 120 cycles and 20%
       backpressure, bit-exact against the model (``make test``)
   * - DR-24
     - 64x16 16-QAM, 12 symbols, four code blocks per layer of about three
       symbols each. Block 0 decoded and blocks 1 to 3 failed. An estimate
       from the first symbol alone loads the filter for near-perfect
       priors, and on symbols 3 to 11 the SINR fell from 12.2 dB (MMSE
       op) to 9.0 dB at sigma2 = 3.
     - high
     - The 12 sample REs are min(nsym, 4) runs spread over the PRB's
       symbols, covering every subcarrier once.
     - ``make accuracy`` with priors shaped as code blocks, a quarter and
       three quarters of the symbols perfect: the pass no worse than the
       MMSE op
   * - DR-25
     - Prologue at 64x16 256-QAM, perfect priors, sigma2 = 3. The block
       exponent was fixed from G's diagonal at about cycle 156 and the
       loads came after the estimate at about cycle 400. A_jj was 5.7
       times the diagonal that set the exponent and saturated.
     - high
     - The loads are formed as soon as a vbar set fills, the Gram of a
       PRB waits for them, and the exponent comes from G_jj + lambda_j.
     - soft_load_exp_64x16 and soft_load_exp_16x16, perfect priors at a
       large sigma2 with the first PRB included, bit-exact, and the
       gsic_sched checker's assertion that a SOFT Gram never starts
       before its set is full (``make test``)
   * - DR-26
     - nsym 3 (groups of 16, 16 and 4 REs), 64x16, sigma2 = 3,
       vbar = 0.01, no priors on symbol 2. Padding the empty slots with
       vbar_j scales a group's deviation by n / 16, and the 4-RE group
       reported 10.5 dB against a true 6.9 dB.
     - medium
     - The group mean is over the REs the group holds, and the deviation
       is scaled by 16 / n from a 16-entry constant table.
     - soft_symshape_n1, soft_symshape_n3, soft_symshape_n5 and
       soft_symshape_n14, priors that differ between symbols, bit-exact,
       and the cover points of D_k above and below 1 (``make test``,
       ``make coverage``)
   * - DR-27
     - The plan's RAM table listed small flop stores while the SOFT budget
       counted only RAM wrappers, and put a new 4,096-bit flop store at
       the threshold. Counted the first way the total is about 170,400
       bits. gsic_wr's write buffer of 5,120 flop bits broke the rule.
     - medium
     - One rule: the budget counts stores behind RAM wrappers, a store of
       at most 4,096 bits may be flops and is reported beside it, and a
       larger one sits behind a wrapper. gsic_wr's buffer is brought
       under the limit.
     - ``make synth-count``, which reports the RAM-wrapper bits, the total
       of flop stores and the largest one, and fails on a flop store over
       4,096 bits
   * - DR-28
     - 16 layers with the floor binding, at a floor of 8 LSB: 14 users in
       nearly one direction (their combination x, with nearly equal
       weights, at 0.13 LSB in the exact Gram) beside 2 independent
       users, largest diagonal 64,300. The exact A has a least eigenvalue
       of 8.13 LSB, but the real and imaginary parts of each Gram entry
       round separately, and with the roundings against x the stored A
       has -0.60 LSB and is not positive definite. The plan's bound of
       k/2 LSB for k copies counted one real error per entry.
     - medium
     - The correct bound is stated: the Gram store's rounding takes at
       most 0.5 + 15 sqrt(2)/2 = 11.1 LSB off the least eigenvalue at 16
       layers. SIGMA2_MIN stays 16 LSB, above it, so every stored A is
       positive definite, and the SOFT loads stay as built.
     - The bound in the numerics specification, section Array and block
       exponent. The failing PRB has not been realized from 16-bit
       samples, so no case or unit test runs it yet
   * - DR-29
     - The plan said the factorization order does not depend on the
       priors. It does, through the block exponent, which op SOFT takes
       from G + diag(lambda): stored diagonals of 1,001 and 1,002 LSB at
       the MMSE op's exponent give 501 and 501 one exponent higher, and
       the tie reorders them. A test written from the old sentence fails.
     - low
     - The order depends on the priors only through the block exponent.
       It is the MMSE op's wherever the exponent is, all-zero priors
       included, and otherwise changes only the rounding of Q, so the
       extrinsic property holds.
     - Model tests test_soft_order_moves_only_with_the_exponent (noisy
       PRBs with perfect priors on half the bits, three of whose orders
       differ from the MMSE op's only between layers that tie after the
       shift) and test_soft_with_zero_priors_is_mmse (``make
       test-model``); ``make unit-array`` with SOFT loads that raise the
       exponent, gram_rank and gram_order against the model
   * - DR-30
     - A queue reset in the middle of an inverse of a 64x4 job. gsic_ldl
       is cleared after inv_start with no inv_done, and the next job's
       first Gram flush rewrites rank and order inside the window that
       gsic_ldl_checker holds open from inv_start to inv_done, so the
       checker fires falsely. rst_n did not reset the ranker's order,
       ranks and valid bits, which the sequencer reads every cycle.
     - low
     - rst_n and the queue reset set rank and order to identity and clear
       the ranker. The checker's window closes on inv_done, on the queue
       reset's clear or on rst_n.
     - A queue reset inside an inverse followed by a clean job, with
       gsic_array_checker and gsic_ldl_checker bound, and the runs from
       random initial state (``make test``)
   * - DR-31
     - Text the change left wrong: the plan's numerics still held sigma2'
       at one LSB, its tie sentence said identical channels have a
       diagonal Gram, and the accuracy figures that move with the order
       (the SIC gap at 64x16, the agreement, the SOFT code-block ratios
       and the stage errors) were not listed as changing.
     - low
     - The floor of 16 LSB, the tie rule limited to orthogonal channels
       and every moved figure are written in the numerics specification,
       each with its make target and commit.
     - ``make accuracy`` at the commit that lands the order, its figures
       in the numerics specification, sections Measured accuracy and
       Measured accuracy of the pass

The review also noted that the Gram's held-vector loads from the
single-port H bank of the next PRB cost about L cycles per PRB. They were
kept and counted in the cycle budget, so the DR-1 cases cover them. The
review of op SOFT noted that SINR1 / D needs one wide multiplier beyond
the four of the ztilde add and the correction, so the pass takes the
count to 299 of 300.

Status of the runs
------------------

Every case, unit test and model test named above for DR-1 to DR-27 and
R2-1 to R2-3 runs in ``make test``, the top-level cases against the RTL,
and ``make test`` also runs ``make accuracy``. In its last full run, in
``bash .ci/run`` on commit 1bf7a6b, all of them passed and every accuracy
target was met (verification document, section Status). The model
self-checks also check that the order_change cases reorder the layers in
the bit-accurate model. The cycle counts of the rated slots, SOFT among
them, are in the README, section Measured results, and ``make
synth-count``, which DR-15 names, is reported in the implementation
document, section Synthesis.

The cut of a prior read error is set at landing (design description,
subsection Prior read errors), and soft_err_prior_straddle (an error on a
prior beat whose first RE began in the beat before) and
soft_err_prior_and_h (a prior error and an H error in one job) cover it.
Building the pass found one more fault of the specification: the order
rule of y bursts could not hold across a prior cut, because no prior
burst past the cut is issued, so a y burst that reads REs on both sides
of it would wait for ever. The rule now counts only the REs before the
cut (interface specification, section Reads of a SOFT job), and ``make
unit-rd`` runs it with a SOFT job at 16 antennas, 16 layers of 256-QAM
(B = 128) and a prior error.

DR-28 to DR-31 belong to the factorization order. The model tests named
for DR-29 pass in ``make test-model``, and ``make accuracy`` met every
target at commit 54a361b with the figures that the numerics specification
gives. ``make unit-array`` (order and rank against the model, SOFT loads
that raise the exponent) and the top-level cases order_ties and
qreset_mid_inverse, which fails unless its queue reset lands inside an
inverse, pass in ``make test``. The failing PRB of DR-28 has not been
realized from 16-bit samples.
