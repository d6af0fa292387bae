Global buffer
=============

``bz_glb`` is ``GLB_BANKS`` banks of 8 KiB, each one ``bz_ram_sp_256x256``
macro of 256 words of 256 bits. Word address bits [12:8] select the bank, so
bank ``b`` holds words ``b * 256`` to ``b * 256 + 255`` and a sequential
stream stays in one bank. The full design has 32 banks and the layout
configuration has 4. The port list and the owner of each port are in the
microarchitecture note.

Pipeline
--------

An access takes four stages. We keep the arbitration and the return mux out
of the macro cycle, so the macro sees registered inputs and its output goes
through one mux into a register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Request
     - Each bank runs its own ``bz_rr_arb`` over the ports that address it.
       The grant is the port's ``o_req_ready``, combinational from the request.
   * - Macro inputs
     - The winner's enable, write flag, word and data are registered per bank.
   * - Macro access
     - The macro reads or writes. Each port carries its read flag and bank
       index alongside.
   * - Return
     - Each port selects its bank's read data into ``o_rdata``.

Read data therefore appears on ``o_rvalid`` exactly ``GLB_RD_LATENCY`` (3)
cycles after the handshake, in request order, and cannot be held back. A
reader must have room for it before it asks.

The grant is the only combinational path through the unit, from
``i_req_valid`` and the request's bank bits to ``o_req_ready``. It cannot be
registered without losing either the fixed read latency or one request per
cycle on a port. Every requester must therefore drive its valid and request
from its own registers, so that the path runs from a requester register
through the arbiter and back into the requester and crosses no third unit.
The two DMA ports do (``bz_dma`` registers ``i_flush`` for this reason).

Arbitration
-----------

A bank grants one port per cycle. Every request is accepted in the cycle it is
granted, so the round-robin pointer moves on every grant. A port that holds
its request is passed over by at most seven others and is granted within
eight cycles. Ports on different banks never interact, and the macros have no
write mask, so every writer sends whole words.

Two accesses to one word can only meet in one bank, where the grant order
decides. A read granted after a write to the same word returns the new data.

Counters
--------

``o_count`` is registered and reports the previous cycle. ``glb`` is 32 bytes
per granted access and ``stall_glb`` is the number of ports with a request
that was not granted. The other fields are zero.

Checks
------

The RTL asserts that no request addresses a word at or beyond
``GLB_BANKS * 256``, that no port waits eight cycles, that ready only follows a
request and that every granted read returns after the fixed latency.

We test the buffer alone in ``tb_bz_glb``. All eight ports issue random reads
and writes, mostly on two hot banks that move every few hundred cycles, with a
load that also moves between 20% and 100%. A reference memory in the
testbench is updated at each grant, and every read must return its word at
exactly the third cycle. The testbench also checks one grant per bank per
cycle, the eight-cycle bound, the counters, a reset under traffic and an
access in the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Result
   * - ``glb_banks32``
     - 32 banks, 40,000 cycles
     - pass, worst wait 7 cycles
   * - ``glb_banks4``
     - 4 banks, 40,000 cycles
     - pass, worst wait 7 cycles
