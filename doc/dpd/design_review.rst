..
   ============================================================================
   design_review.rst
   Failing cases found in the DPD architecture and their cover
   ============================================================================

#################################
Kohima DPD Actuator Design Review
#################################

.. sectnum::

******
Method
******

The architecture of the DPD actuator was read against the requirements before
any RTL was written, and every fault that a concrete case could show was fixed
in the architecture. Case D7 was found later in the design and fixed in the
same way, and cases D8 to D10 came from a review of that fix. Case D11 was
found in the block and fixed by a disarm command, and D12 came from the review
of that change. Case D13 came from the same check of the memories as the CFR
block's prototype port. The cases are
listed in the table below, with the fix that the design carries and the test
that covers it. Test names are those of the top-level DPD test list (``make
dpd_test``), and every test runs in both builds.

*****
Cases
*****

The cases and their cover are given in the table below.

====  ===================================================  ========  =====================================================  ====================================
Case  Failing case                                         Severity  Fix                                                    Cover
====  ===================================================  ========  =====================================================  ====================================
D1    Path delay 300.5 samples, gain -6 dB, phase 90       Major     Results are residuals. A write-back composes the lag    align_d1
      degrees. A second alignment run on the aligned                 and fraction with the delay in 1/64 sample, with
      capture measured lag 0 and gain 1 and a write-back             carry and borrow, and multiplies the observation
      of absolute values undid the first run. Aligning               gain by 1/g with saturation. A write-back clears the
      the same capture twice added the lag twice.                    capture's valid state.
D2    Trigger on the window marker. Every window started   Major     Captures are one-shot. Software arms, the first        capture_triggers,
      a new capture while software read the previous                 trigger while armed starts a capture, completion       register_capture_errors
      one, so reads and the alignment saw mixed captures.            disarms, the data stay valid until the next arm, and
                                                                     arming while an alignment runs is refused.
D3    512 lags over 4096 samples need 2,097,152 complex    Major     The lag search runs on a 1024-sample segment with      align_run_time
      multiply-accumulates, over 1 ms with a few                     four complex multipliers, and one more pass takes
      multipliers.                                                   full-length sums at the peak and its neighbours.
D4    Large build, input tap, path delay 1000 samples.     Major     The input tap is the bypass-matched copy at the        align_long_delay, align_edges
      The input tap needed an integer delay near 1030                output stage, so both taps share the output latency.
      while the output tap needed 0, and a write-back of             A write-back that leaves the delay range is refused
      1030 wrapped to 6.                                             and reported as not found.
D5    Branch 3 changes from l = e = 2 to l = 0, e = 3      Major     Each beat takes a bank tag at the envelope tap and     swap_delay_change, swap_stalled,
      across a swap. Beats between the envelope tap and              carries it to the sum. The old bank becomes the        swap_traffic, pending_edge
      the data tap used x(n) F_new(abs(x(n-2))). A swap              shadow only when no beat tagged with it remains.
      issued while m_axis_tready was low let shadow                  While the swap is pending, shadow writes and a
      writes reach the bank about to go live.                        second swap are refused.
D6    Bypass cleared before the first beat after reset.    Minor     The block behaves as if every sample before the        reset_history, reset_traffic
      Up to 7 output samples used data and envelope                  first beat after reset were zero.
      history from before the reset.
D7    Arm and capture with delay D0, fraction f0 and       Major     The capture unit holds the settings of its arm, and    align_settings_changed
      gain C0, write D1, f1 and C1, then align with                  the write-back composes with those. A register
      write-back. The write-back composed with the                   write after the capture stays accepted and takes
      registers and wrote 64 D1 + f1 plus the residual,              effect at the next arm unless a write-back
      so the next capture was misaligned.                            replaces it.
D8    The same case read against the alignment document,   Minor     The alignment and capture documents and the register   align_settings_changed
      which took D, f and C from the registers at the                map say that the write-back composes with the
      write-back, so a model written from it predicted               settings held since the arm and replaces a later
      64 D1 + f1 plus the residual.                                  write.
D9    Settings rewritten after the capture, with the       Minor     None needed beyond D7. The tests cover a write-back    align_settings_changed, model cases
      capture's own settings out of range for the                    out of range by the capture's settings (not found,     align_armed_settings and
      write-back (D0 = 1020, D1 = 1015), and the same                registers and valid kept), by the rewritten settings   align_armed_out_of_range
      with write-back off and then on.                               only (found), and write-back off then on.
D10   Arm with D0 = 300, capture, write D1 = 0, align      Minor     The interface specification states that the results    None (specification only)
      with write-back off. ALIGN_LAG is relative to 300,             are residuals against the settings of the arm and
      but no register shows 300 any more.                            that software composing them must keep those
                                                                     settings.
D11   Level trigger with CAP_LEVEL at 0xFFFF, then ARM.    Major     CMD.DISARM returns the unit from Armed or Capture to   capture_disarm_level,
      No trigger ever comes, ARM keeps the same                      Idle with no done or aborting pulse and no count, and  capture_disarm_external,
      settings, and every capture-setting write, window              a disarm wins over a trigger, a start, completion      capture_disarm_marker,
      read and alignment is refused while armed, so only             and an abort in its cycle. The same holds for the      capture_disarm_level_lost,
      a block reset, which disables the actuator, freed              external and marker sources and a level that the       capture_disarm_meets,
      the capture unit.                                              signal no longer reaches.                              capture_disarm_random
D12   A block without the disarm command takes a CMD       Minor     ID reads 0x4B445002, one version above the block       register_map
      write of 0x20 as no command, so software cannot                without the command.
      tell whether DISARM exists.
D13   A reset shortly before a clock edge during a TABLE   Major     The write fields and the bank of a table write and     Assertions of kcf_dpd_regs, kcf_dpd_lut and
      write, or in the cycle that stores the last beat of            the write enable, address and data of the capture      kcf_dpd_obs in every test, and the bank proof
      a capture. Entry, bank, address and data came from             memories are flops without reset, and only the         (make dpd_formal). No simulation can place a
      flops that rst_n cleared at once, so another entry             request valid and the port enable are reset. The       reset inside a setup window.
      or a word of a completed capture could be written.             interface specification says that the one write
                                                                     that meets a reset may be lost.
====  ===================================================  ========  =====================================================  ====================================
