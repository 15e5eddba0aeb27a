=============================================
puf_selftest built-in self-test specification
=============================================

.. contents::
   :depth: 2

1. Overview
===========

``puf_selftest`` checks the arbiter-PUF macro (its two delay chains, the
arbiters and the delay-difference test circuit) before its responses are
trusted: after reset when the strap ``selftest_auto_i`` is high, and on host
command. It needs challenges of its own choosing, which the controller's
command set cannot produce, so it sits on the macro port: the macro's inputs
pass through its multiplexer, and the macro's asynchronous outputs fan out to
the controller's synchronizers and to the self-test's own.

::

                       +---------------- puf_selftest ----------------+
  sojourn_puf          |                                              |
  puf_challenge_o ---->| ctrl_challenge_i --+                         |
  puf_delay_sel_o ---->| ctrl_delay_sel_i --+--[AND-OR mux]--> puf_*_o|----> macro inputs
  puf_launch_o ------->| ctrl_launch_i -----+      ^ select (flop)    |
                       |                                              |
  puf_r1_i .. done_i <-+------------------------------+  puf_r*_i     |<---- macro outputs
   (controller's own   |                              +--> own sync   |      (asynchronous)
    synchronizers)     +----------------------------------------------+

2. Parameters
=============

===========  =======  ================================================
parameter    default  range
===========  =======  ================================================
N_STAGES     64       multiples of 4 from 32 to 128 (the controller's)
EVAL_CYCLES  4        2 to 15 (the controller's)
===========  =======  ================================================

3. Ports of ``puf_selftest``
============================

==================  =====  ========  ========================================================
port                dir    width     meaning
==================  =====  ========  ========================================================
clk_i               in     1         the single clock (400 MHz target)
rst_ni              in     1         active-low reset, asynchronous assert, synchronous deassert
wb_cyc_i            in     1         Wishbone B4 pipelined slave, as the controller's
wb_stb_i            in     1
wb_we_i             in     1
wb_adr_i            in     12        byte address; bits [1:0] ignored
wb_dat_i            in     32
wb_sel_i            in     4
wb_dat_o            out    32        from a flop
wb_ack_o            out    1         from a flop
wb_err_o            out    1         from a flop
wb_stall_o          out    1
irq_o               out    1         from a flop
ctrl_challenge_i    in     N_STAGES  the controller's ``puf_challenge_o``
ctrl_delay_sel_i    in     1         the controller's ``puf_delay_sel_o``
ctrl_launch_i       in     1         the controller's ``puf_launch_o``
puf_challenge_o     out    N_STAGES  to the macro: one AND-OR level from the selected flops
puf_delay_sel_o     out    1         to the macro, likewise
puf_launch_o        out    1         to the macro, likewise
puf_r1_i            in     1         from the macro, asynchronous; the same nets also reach
puf_r2_i            in     1         the controller's ``puf_r*_i`` and ``puf_done_i`` directly
puf_r3_i            in     1
puf_done_i          in     1
selftest_auto_i     in     1         strap, static after reset: run the enabled tests after
                                     reset with their reset-default limits
selftest_busy_o     out    1         from a flop: the self-test owns the macro or is running
selftest_pass_o     out    1         from a flop: the last run ended with every enabled test
                                     passed
selftest_fail_o     out    1         from a flop: the last run ended with a fail or an error;
                                     taken by ``puf_keygen`` (ORed into ``alarm_i`` by the
                                     integrator) and by ``puf_auth`` (``selftest_fail_i``)
==================  =====  ========  ========================================================

``selftest_pass_o`` and ``selftest_fail_o`` are never high together; both are
low after reset and while a run is in progress.
