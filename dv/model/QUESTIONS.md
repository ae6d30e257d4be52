sample: itr.rst NCO step 1: when a negative kick makes q < 0, q = max(q + s, 0) skips a bit instant, so the reader's stream loses a bit (a cycle slip); at the default kick sizes the model shows several slips per 2,048-bit sector and the sector's data shift by one bit each time. Modelled as written; q = max(q, 0) removes every slip in the same runs. Please confirm which one the RTL does.
sample: itr.rst Acquisition: with m2 = wrap(th2 - thR + 256), exact sampling of the 1100 preamble gives th2 - thR = 512 (mod 1024), so m2 = -256 and acquisition ends a quarter bit off; with +512 the model lands within 0.06 bit of the bit centres. Modelled as written (+256).
sample: itr.rst Acquisition: are the bits of block c0, which carries the start marker, tracked? Assumed not, they are acquisition bits 0 and up and carry loop_err.valid = 0.
sample: itr.rst Timing error detector: assumed the kick of block c is computed from the Z of block c - 9 and the step of block c uses F after the updates from the Z of blocks up to c - 10, as the latency sentence says.
sample: itr.rst default ITR_LOOP (KP_SHIFT 4, KI_SHIFT 6) is unstable in the model with the 9-clock latency at the default nominal target (32, 64, 32); KP_SHIFT 6 and KI_SHIFT 10 track well with a nominal of (20, 40, 20). No spec change assumed, the tests program their own gains.
sample: fe.rst Thermal-asperity detector: an 8-sample window that ends with lane 0 needs seven earlier samples, but the text says only the previous block's four are used. Assumed a true 8-sample moving window over the two previous blocks.
sample: fe.rst Gain and baseline loops: assumed gain_shift, baseline_shift and the freeze bits are read from the bank of the block being updated (block m - 3 for the gain, m - 4 for the baseline).
sample: spec.rst Sector format: a pulse only 128 bits before the latest reader's mark puts the earliest reader's mark 64 bits after the pulse, inside the default sync open region (128 bits) and before acquisition ends (bit 90), so that reader is always missing. The channel generator pulses 200 bits before the latest reader's mark by default. Suggest the rule read "at least 128 + 64 bits" or a smaller default OPEN.
sample: sync.rst Aligned stream: assumed "16 clocks after the previous sector's final word or abort" means the first pop comes at least 16 clocks after the clock in which that final word (or the aborted indication) is on out.
sample: sync.rst Gate fall and new start markers: assumed a resolved sector whose first word has not yet been popped counts as waiting for delivery, so a new start marker aborts it.
sample: sync.rst Resolution: at a skew spread of exactly 64 bits the measured mark of the latest reader can land at m_min + 65 because a reader's bit count at the start marker depends on where its bits fall in the block, which makes it missing. Tests at the limit should use a spread of 63 bits or expect the missing flag.
detect: iti, which ITI taps does a sector use while adaptation is not built? Assumed the ITI_TAP registers of the sector's own bank, captured with det at its last bit, for every pass of its round.
detect: itc, the slot captures N, S, det and the start state at wr.last but no ITI taps, and pass_desc.iti_valid is never set without adaptation. Assumed the canceller and column stage then read the bank taps above.
detect: row and col, the target is the descriptor target (the equalizer's adapted target at the sector's last bit) with the main tap at 32. Assumed the sample path hands it over in that scale.
detect: sbuf, the void rule does not name a tail entry of an inner lane past N. Assumed it cannot occur for a legal N, and the model refuses such a sector.
detect: col, a segment soft symbol adds this pass's le_row to the previous pass's le_col from rd_late. Taken as written.
detect: itc, DET_PASSES resets to 8 on-the-fly passes while the plan's default is 2. Test cases write OTF_PASSES explicitly.
detect: interface, a message partly sent at reset is not resumed. The scoreboard accepts any prefix of the pre-reset messages and resumes at the first sector after the reset.
detect: itc, cuts and overruns depend on cycle timing, so the model predicts none. Tests are sized to avoid pressure, and a cut flag or overrun seen there is reported as a mismatch.
lead: spec.rst Sector format: the rule now reads at least 208 preamble bits before the latest reader's mark at the pulse, so the earliest reader's mark comes at least 144 bits after it; generate stimulus to that rule.
lead: eq2d.rst Slicer: the equalizer now works in the row detector's scale (b = 1 if z >= ISI, T = 32a + ISI, e = z - T, lone symbol z = 32); model it so.
lead: itc/regs: the on-the-fly pass budget resets to 2, as the plan says; test cases still write it explicitly.
sample: itr.rst the updated NCO (slip with q + s), m2 with +512, the clamped kicks, the wrapped acquisition kick and the slicer seeding are modelled as now written; the first two sample questions above are closed by that text.
sample: itr.rst Performance: with the current text the model acquires at bit 83 and tracks with no slip at every start phase when the noise is low (ITR alone, 2T preamble then random data, erf pulse PW50 2 bits, nominal 20/40/20, ratio 0.9375, noise 0.3 y units), but at 2.7 y units (about 29 dB) two of five start phases miss the 100-bit target and slip 10 to 14 bits in 5,000 (KP_SHIFT 6, KI_SHIFT 10). A 16-LSB signal through the 6-bit ADC is already near that noise level, so top-level stimulus uses a 22-LSB signal and high SNR until the loop is settled.
sample: sync.rst Aligned stream: the 18-clock wait is modelled from the clock of the previous sector's final pop or abort to the next first pop.
sample: itr.rst Performance: with the gains the section quotes for the unit test (KP_SHIFT 5, KI_SHIFT 3 at 0.94, 3 and 1 at 0.5) the model of the text does not lock at all for a nominal of 32/64/32 (hundreds of slips per 5,000 bits, also at low noise), because the integrator step is then about 2Z per block against a 9-block delay. Which nominal target and signal level does the unit test use? The model tests use KP_SHIFT 6 and KI_SHIFT 10 at a nominal of 20/40/20.
fe-itr: itr.rst NCO step 1 now clamps: if q < 0, q = 0, except in block J (the block that takes the acquisition kick), where q = q + s and the block slips. A tracking reader never loses or repeats a bit; the RTL does the same.
fe-itr: itr.rst Acquisition: the spec says m2 = wrap(th2 - thR + 512), and the RTL uses +512. Note that window 2 now holds bits 32 to 47, dm is the drift over 32 bits, F = clamp(-rnd(dm * step, 7)), C uses rnd(dm * dist, 15), and bit 40 and bit 47 set dist and J = b47 + 14.
fe-itr: itr.rst Acquisition: the bits of blocks c0 to J - 1 are not tracked and carry loop_err.valid = 0, as assumed.
fe-itr: itr.rst Timing error detector: confirmed, the kick of block c comes from the Z of block c - 9, and the step of block c uses F after the updates from the Z of blocks up to c - 10.
fe-itr: itr.rst Loop gains: the spec sets no default gains, and the register reset values belong to regs.rst. The unit test uses kp_shift 4 with ki_shift 4 at ratio 0.5 and kp_shift 4 with ki_shift 3 at 0.94, with a nominal target of (16, 32, 16); the gains scale with the square of the nominal amplitude, so larger targets need larger shifts.
fe-itr: fe.rst Thermal-asperity detector: the window is a true 8-sample moving sum that reaches into the two previous blocks (lanes 0..k of block n, all of block n - 1, lanes k + 1..3 of block n - 2), as assumed. The RTL read past its history before; it now matches.
fe-itr: fe.rst Gain and baseline loops: confirmed, gain_shift and gain_freeze come from the bank of block m - 3, baseline_shift and baseline_freeze from that of block m - 4; the spec now says so.
sample: itr.rst Performance: the channel generator's matched settings now use KP_SHIFT 7 and KI_SHIFT 6, which slip least in the model; at 2 y units of noise no pair tried (KP_SHIFT 5 to 7, KI_SHIFT 4 to 12) keeps all 24 runs (ratios 0.5 and 0.94, offsets of -0.5 % and +0.5 %, six start phases) free of slips, and the 16-bit DFT windows leave about 10 % frequency error per unit of noise.
sample: itr.rst the latest text is modelled (tracking kicks clamp q at 0, only block J slips, window 2 on bits 32 to 47, 13-bit angle inputs). The matched settings now follow the unit test (nominal 16/32/16, KP_SHIFT 4, KI_SHIFT 3 above a ratio of 0.7 and 4 below), which replaces the gains in the earlier sample lines. At 30 dB with readers centred on their tracks, every run of the model meets the RMS target and 26 of 48 (ratios 0.5 and 0.94, offsets of -0.5 % and +0.5 %, four phases, three readers) acquire after bit 100, the worst near bit 150, in line with the section's own table.
sample: itr.rst Performance: at 25 dB and a ratio of 0.94 two of three readers never lock in the model (RMS error about 0.29 bit) for every gain pair tried (KP_SHIFT 4 to 6, KI_SHIFT 3 to 6), and readers placed 0.15 track pitch off centre (9 % less signal, 5 % ITI) lose lock at 30 dB. The accuracy target near BER 1e-3 needs lower SNRs than this.
detect: spec, Unit boundaries fixes the column stage at sol_top.u_col, but no instance answers to that path in the top. The testbench's column boundary check is therefore behind its own define until the name is settled.
