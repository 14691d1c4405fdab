Traffic manager design review
=============================

The traffic manager's plan was reviewed before any design work by a
reviewer who had only the requirements and the plan. Each finding was
worked as a concrete case through the plan and then fixed in it. The
buffer pipeline's protocol model found one more fault, which the ingress
as built already avoids. The tables keep the failing case, its severity,
the fix and the test or run that covers it. Unit tests run as ``make
tmunit-NAME`` and the buffer pipeline model as ``make tm-model``. The
phases named in parentheses are described in the traffic manager's test
plan. Top-level tests run as ``make tmtop-NAME``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One-beat packets A and B of class 3 to port 5 on consecutive
       cycles. B reads the queue's tail in the cycle that A's enqueue
       moves it, so B writes the cell A just wrote. A is lost, A's new
       tail leaks, the count says two packets, and the port later reads
       the empty tail as a packet and frees it while it is still the
       tail. A port that chooses again in the cycle its last read returns
       has the same hazard on the read side.
     - high
     - Two forwards. A first beat takes the tail allocated by its queue's
       last beat still in the pipeline (in the ingress). A port's proposal
       counts the queue it is reading without the packet being read, and
       the port commits in the cycle after its last read returns, when the
       head has moved (in the scheduler). Both are in the buffer pipeline
       model.
     - ``tmunit-in`` (back-to-back one-beat packets), ``tmunit-qm``
       (back-to-back one-beat packets on one queue, a queue emptied and
       refilled in one cycle), ``tmunit-sch`` (every packet sent whole
       and in order), ``tmtop-back_to_back``, ``tm-model`` (findings B2
       to B5)
   * - 2
     - Eight classes send 1,024-byte packets to every port, so every last
       beat takes the same allocator slot and all 64 tails land in bank
       15. Then 64 one-beat packets, one per queue, write bank 15 on 64
       consecutive cycles while port 0, in the middle of a jumbo packet,
       needs a cell there. It waits up to 72 cycles and TVALID drops
       inside the frame, unless the FIFO holds 9 cells, which breaks the
       32-cycle pause bound and the 12-cycle latency.
     - high
     - The allocator skips banks that hold 5 reserved cells and the bank
       being written, so a write run to one bank is at most 5 cycles while
       another bank below the cap has a free cell. The port FIFO (4 cells)
       and start rule are sized from that. The case where only banks at
       the cap have free cells is stated as a limit of the no-gap rule
       (Buffer and port timing in the traffic manager interface).
     - ``tmunit-buf`` (``cap_lineup`` and ``capped_only``: run length
       against the bound, and the state with only capped banks free),
       ``tmunit-sch`` (aligned tails with runs of 5 writes aimed at a
       port's next cell, no-gap assertion on every port),
       ``tmtop-tails_one_bank``
   * - 3
     - Class 0 with ALPHA 1/64 sends one 9,216-byte packet into an idle
       block. Its shared use reaches the threshold at cell 75, headroom
       starts, XOFF goes up, and the source stops the packet at about cell
       80. Its cells cannot leave until the packet is complete, and XON
       needs its shared use to fall, so nothing moves again. Ordinary
       settings with lossy floods reach the same state.
     - high
     - Each lossless class's minimum holds one MAX_LEN packet (a register
       rule), and XOFF drops when the class's shared use is zero.
     - ``tmunit-adm`` (a jumbo packet stopped by XOFF in its middle at
       ALPHA code 0 with lossy queues congested), ``tmtop-jumbo_xoff``
   * - 4
     - Port 1 is paused for class 0 during a lossy flood on a shaped port.
       Class 0 crosses its threshold and fills its headroom. The flood
       stops, the free pool grows, the threshold rises past the class's
       shared use, and XOFF drops while the class has freed nothing. Class
       0 resumes, reaches the new threshold, and its next cell finds no
       headroom: an overrun with a compliant source and legal registers.
     - high
     - XOFF stays up until headroom use is zero and shared use is
       XON_DELTA below the threshold, or zero. Freed cells return by count
       to headroom, then shared, then the minimum.
     - ``tmunit-adm`` (XOFF held while a paused port keeps the headroom
       full, then XON only with the headroom empty), ``tmtop-xon_headroom``
   * - 5
     - Class 2 is in the middle of a 10-beat packet when the block alone
       is reset. The source holds beat 5 through the reset, as AXI4-Stream
       requires, and the block takes it as a first beat, so a 6-beat
       fragment leaves as a frame with a valid FCS.
     - medium
     - Every class context leaves reset discarding through its next TLAST,
       counted in RESET_DROP. A reset in the middle of a frame truncates it
       at the MAC, so the MACs' transmit paths are reset with the block.
     - ``tmunit-in`` (reset of every class mid-packet, with a beat held
       through the reset and presented in the first cycle after it),
       ``tmtop-reset_mid`` (with an APB access in the first cycle after
       reset)

Protocol model
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A two-beat packet of class 0. In cycle 2 its first beat is in stage
       2, takes cell 3 and opens the context, while its second beat in
       stage 1 still reads the idle context. In cycle 3 the second beat is
       taken as a new first beat and fills the queue's tail cell again,
       and cell 3 is lost.
     - high
     - A beat in stage 1 takes its class's context as stage 2 writes it in
       the same cycle (the context forward in the traffic manager
       architecture).
     - ``tmunit-in`` (interleaved and back-to-back beats of one class),
       ``tm-model``
