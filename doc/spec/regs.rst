Registers (sol_regs)
====================

``sol_regs`` is the APB4 slave of the block. It holds the shadow set, the two
active setting banks, the interrupt logic, the counters and the statistics
queue. The register map, the access rules and the reset values are in the
interface document, and this section gives what the other units see.

Ports
-----

====================  =====  =====================================  ==============================================
Port                  Dir    Type                                   Meaning
====================  =====  =====================================  ==============================================
``clk``               in     logic
``rst_n``             in     logic                                  asynchronous reset, active low
APB4 signals          both   as at ``sol_top``                      ``psel`` to ``pslverr``
``pulse``             in     logic                                  sector pulse, registered at the top
``bank[2]``           out    ``sol_set_t``                          settings of banks 0 and 1, registered
``start_bank``        out    logic                                  bank for a start marker in this clock
``stat_valid``        in     logic                                  push a statistics record
``stat``              in     ``sol_stat_t``                         the record
``evt_overrun``       in     logic                                  a sector overran
``evt_sync_fail``     in     logic                                  a sector failed sync
``evt_abort``         in     logic                                  a sector was aborted
``evt_cut``           in     logic                                  a sector was cut
``evt_mismatch``      in     logic                                  a verdict did not match
``verdict``           in     ``logic [NTRACKS-1:0]``                a track consumed a verdict message
``eq_target_valid``   in     ``logic [NTRACKS-1:0]``                a track's equalizer passed its target on
``eq_target``         in     per track, ``MEM`` x s8                that target, as adapted
``skew_clear``        out    logic                                  clear the stored skews' valid bits
``skew_load``         out    logic                                  load the stored skews from ``skew_value``
``skew_value``        out    ``logic [NREADERS-1:0][SKEW_W-1:0]``   skews to load, reader ``r`` in element ``r``
``skew_stored``       in     ``logic [NREADERS-1:0][SKEW_W-1:0]``   stored skews of ``sol_sync``
``skew_valid``        in     ``logic [NREADERS-1:0]``               their valid bits
``irq``               out    logic                                  interrupt
====================  =====  =====================================  ==============================================

Every ``evt_*`` input, ``stat_valid`` and each bit of ``verdict`` counts as one
event in every clock in which it is high.

Banks
-----

``start_bank`` is ``ARM ? ~active : active``, formed from registers, so it is
valid in the clock in which ``pulse`` is high. That is the clock in which the
front end builds the start marker. At the end of that clock an armed shadow set
is written into ``bank[start_bank]``, ``active`` takes ``start_bank`` and
``ARM`` clears. The new settings therefore appear on ``bank`` one clock after
``pulse``. A unit must not read the tagged bank before the clock after the
marker was built. Every unit reads its bank at least one register stage behind
the front end input, which meets this.

The bank that is not active never changes while a sector that uses it can
still be in the sample path, because the formatter places at least a preamble
and a postamble between two pulses.

Both banks reset to the reset values of the shadow set, and ``active`` resets
to 0.

Statistics queue
----------------

The queue is a four-entry FIFO of ``sol_stat_t`` records with a read pointer,
a write pointer and a level, built from the same ``sol_fifo`` as the skid FIFO
of the streams. In a clock with ``stat_valid`` high the record is
written at the write pointer if the level at the start of the clock is below
four. Otherwise it is dropped and ``STAT_DROPS`` grows by one. A read access of
``STAT_SIG`` advances the read pointer at the end of the access when the level
was above zero at the end of its setup phase. The read data, the error
response and this pop decision are all registered at the end of the setup
phase (and again in every wait state), so a read shows the register as it was
then. The level grows by one for a written record, shrinks by one for a
pop and stays for both.

The record words are taken from the record at the read pointer as follows.

=================  ===================================================
Register           Bits from ``sol_stat_t``
=================  ===================================================
``STAT_INFO``      ``tag`` in ``[7:0]``, ``flags`` in ``[15:8]``,
                   ``passes`` in ``[19:16]``
``STAT_ERASURES``  ``erasures`` in ``[POS_W-1:0]``
``STAT_SKEW``      ``skew[r]`` in ``[8r+7:8r]``
``STAT_ERR``       ``err_energy``
``STAT_SIG``       ``sig_energy``
=================  ===================================================

Interrupts and counters
-----------------------

Each W1C status bit is set by its event and cleared by an APB write of 1, and
the event wins when both happen in one clock. ``DONE`` and ``SECTORS`` follow
``stat_valid``. ``OVERRUNS`` follows ``evt_overrun``, and ``VERDICTS`` grows by
the number of bits set in ``verdict``. ``irq`` is the OR of the enabled status
bits, formed from registers without a further stage.

Stored skews
------------

``SYNC_SKEW`` and ``SYNC_SKEW_VALID`` read ``skew_stored`` and ``skew_valid``
like every other register, at the clock edge that ends the setup phase.
``skew_load`` is high for one clock, the clock whose ending edge ends a write
access to ``SYNC_SKEW``, and ``skew_value`` carries the merged write data in
that clock, so ``sol_sync`` takes the new skews at the same edge at which
other registers take their writes. A write with ``pstrb`` clear for some byte
lanes merges them as other registers do, so such a byte loads the value that
the read data held at the end of the setup phase. Only the bytes of readers
the build has reach ``skew_value``, and byte 0 is ignored by ``sol_sync``.

``skew_clear`` is registered. It is high in the clock after the one that ends
a write of 1 to bit 0 of ``SYNC_SKEW_CLEAR``.
