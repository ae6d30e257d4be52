Streams (sol_llr)
=================

Each track has one ``sol_llr``. It sends the messages that the scheduler
commands on the LLR stream, fetching each beat from the track's sector buffer
output port, and it takes the decoder's verdicts from the verdict stream. The
formats seen at the ports are in the interface document.

Ports
-----

================  =====  ============================  ===================================================
Port              Dir    Type                          Meaning
================  =====  ============================  ===================================================
``clk``           in     logic
``rst_n``         in     logic                         asynchronous reset, active low
``send``          in     ``sol_send_t``                message command from the scheduler
``send_ready``    out    logic                         the command is taken in this clock
``sent``          out    logic                         the last beat of a message was accepted
``out_req``       out    ``sol_out_req_t``             beat request to the sector buffer
``out_rsp``       in     ``sol_out_rsp_t``             beat data, ``OUT_LAT`` clocks after the request
``llr_t*``        out    as at ``sol_top``             LLR stream of the track (``tready`` is an input)
``ext_t*``        in     as at ``sol_top``             verdict stream of the track (``tready`` is an output)
``slot_open``     in     ``logic [SLOTS-1:0]``         slot waits for verdicts
``slot_tag``      in     ``[SLOTS][TAG_W]``            tag of each slot
``slot_round``    in     ``[SLOTS][ROUND_W]``          round of each slot
``ext_wr``        out    ``sol_ext_wr_t``              verdict beat toward the decoder plane
``verdict``       out    ``sol_verdict_t``             verdict summary, one clock per message
================  =====  ============================  ===================================================

The type of every struct port is a type parameter with the ``sol_pkg`` type as
its default.

Sending
-------

A command is taken in a clock in which ``send.valid`` and ``send_ready`` are
both high. ``send_ready`` is high when no message is being fetched, or when the
current message issues its last request in this clock, so the next message
follows without a gap.

A data message (``one_beat`` clear) issues requests for beats ``0`` to
``beats - 1`` of ``slot`` in order, one per clock, while fewer than four beats
are held in the skid FIFO or in flight. A one-beat message issues no request.
It takes one place in the same request order and becomes a beat of zeros with
TLAST set. Every beat carries the command's ``user`` as TUSER, and the last
beat of a data message has TLAST set.

Responses enter a four-entry FIFO (``sol_fifo``, in flops) whose head drives
TVALID, TDATA, TUSER and TLAST. A beat requested in clock ``c`` can be on the stream in clock
``c + OUT_LAT + 1`` at the earliest. With TREADY held high a message leaves at
one beat per clock, and a command taken while the stream is idle puts its first
beat on the stream four clocks later. ``sent`` is high in the clock after a beat
with TLAST is accepted.

Verdicts
--------

TREADY of the verdict stream is a register that is low in reset and high from
the first clock edge after it. Accepted beats pass through two register stages.
A beat accepted in clock ``c`` is in the second stage in clock ``c + 2``. When
the first beat of a message is there, its tag and round are compared with those
of every slot. The message matches slot ``s`` when ``slot_open[s]`` is set, tag
and round are equal, and the stream is not itself still sending a message of
slot ``s``. At most one slot can match, because tags are unique among the
slots. In ``sol_top``, ``slot_open[s]`` is set while the scheduler holds slot
``s`` in ``SEND`` or ``WAIT``.

Every beat of a matching message is forwarded on ``ext_wr`` in clock ``c + 3``,
with the matched slot, unless the message is one beat long. Beats that arrive
after the slot has left ``SEND`` and ``WAIT`` are still forwarded, so that the
sector buffer's beat count stays aligned, and the buffer writes nothing for
them. In clock ``c + 3``
of the beat with TLAST, ``verdict`` is valid with the first beat's tag and
round, the last beat's ``pass``, and ``full`` set when the message had more
than one beat. The scheduler does its own matching from ``verdict``, counts
the verdict and raises the mismatch event.

Assertions
----------

The unit checks that TVALID does not fall and TDATA, TUSER and TLAST do not
change while a beat waits for TREADY, that no beat is offered or taken in reset,
and that every response arrives exactly ``OUT_LAT`` clocks after its request.
``sol_fifo`` checks that it is never pushed while full or popped while empty,
and that its count agrees with its pointers.
