Global buffer
=============

``bz_glb`` is ``GLB_BANKS`` banks of 8 KiB, each one ``bz_ram_sp_256x256``
macro of 256 words of 256 bits. Word address bits [12:8] select the bank, so
bank ``b`` holds words ``b * 256`` to ``b * 256 + 255`` and a sequential
stream stays in one bank. The full design has 32 banks and the layout
configuration has 4. The port list and the owner of each port are in the
microarchitecture note.

Ports
-----

Every requester port has the same valid and ready handshake. ``o_req_ready``
is a register, so no path runs from a requester through the buffer and back
into a requester. A port keeps issuing one request per cycle as long as its
requests are granted.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``i_flush``
     - in
     - layer flush, read only by the assertions
   * - ``i_req_valid[p]``
     - in
     - request of port ``p``, taken when ``o_req_ready[p]`` is high
   * - ``i_req[p]``
     - in
     - ``we``, word address and write data. Only the DMA load, psum write and
       PPU write ports may write
   * - ``o_req_ready[p]``
     - out
     - registered, high while the port's request skid has room. It can be high
       without a request
   * - ``o_rvalid[p]``, ``o_rdata[p]``
     - out
     - read data, one word per read, in the order of the port's requests
   * - ``o_count``
     - out
     - ``glb`` and ``stall_glb`` of the previous cycle

The rules a requester must follow:

* A request that is not taken is held, with the same address and data, until
  it is taken. It may only be withdrawn in a cycle with ``i_flush`` high.
* Read data returns at least ``GLB_RD_LATENCY + 1`` (4) cycles after the
  handshake and can take longer when the bank is busy. It cannot be held
  back, so a reader reserves room for it before it asks, and pairs each
  return with its request through a queue popped by ``o_rvalid``.
* A port can have ``GLB_PORT_READS`` (5) reads in flight, two in its skid
  and three in the bank pipeline. A reader that wants one read per cycle
  needs room for that many returns.
* Reads issued before a requester's flush still return after it and must be
  dropped by count.
* A write counts as done for every other port from its handshake. The
  buffer keeps accesses of different ports to one word in handshake order,
  so an interlock that counts handshakes stays correct.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Skid
     - Each port has two request entries. The older one is the port's head.
   * - Request
     - Each bank runs its own ``bz_rr_arb`` over the heads that address it.
   * - Macro inputs
     - The winner's enable, write flag, word and data are registered per bank.
   * - Macro access
     - The macro reads or writes. Each port carries its read flag and bank
       index alongside.
   * - Return
     - Each port selects its bank's read data into ``o_rdata``.

A read is returned exactly ``GLB_RD_LATENCY`` (3) cycles after its grant. A
request that meets an idle bank is granted in the cycle after its handshake,
which gives the minimum of four cycles. Two entries per port are what keep
one request per cycle behind a registered ready: while the head is granted,
the other entry takes the next request.

Arbitration and order
---------------------

A bank grants one head per cycle. The round-robin pointer moves on every
grant, so a head that asks for its bank is passed over by at most seven
others and is granted within eight cycles.

Accesses to one word by two ports are performed in the order of their
handshakes when either of them writes. When an entry arrives, its address is
compared with every entry of the other ports that is still waiting, and the
new entry waits for each one that addresses the same word. The wait ends
when the older entry is granted. Entries of one port are in order anyway,
and requests whose handshakes fall in the same cycle are not ordered.

Progress has two bounds, and both are assertions that a formal run can take
as they are:

* A head that does not wait is granted within ``GLB_PORTS`` (8) cycles.
* Every request is granted within ``2 * GLB_PORTS * GLB_PORTS`` (128) cycles
  of its handshake.

The second bound follows from the first. An entry waits only for older
entries, so the oldest entries of the buffer never wait and one of them is
granted within eight cycles. A new entry has at most 15 entries ahead of it
(two per port, less itself), and entries that arrive later are never ahead
of it, so it is granted within 16 rounds of eight cycles. The bound is far
from the usual case, because entries in different banks are granted in
parallel.

Counters
--------

``o_count`` is registered and reports the previous cycle. ``glb`` is 32 bytes
per granted access and ``stall_glb`` is the number of ports whose head was
not granted. The other fields are zero.

Checks
------

The assertions at the end of ``bz_glb`` are listed below. They run in every
simulation that contains the buffer, the top-level tests included. Each is
a single clocked expression, the form that Yosys reads for a formal run
(``read_slang -U SYNTHESIS``), and the module elaborates in that mode. The
formal note gives the proofs of same-word order and of the 128-cycle bound
from the eight-cycle progress step, which are run on a harness and not on
these assertions.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_addr_in_range``
     - no request addresses a word at or beyond ``GLB_BANKS * 256``
   * - ``a_read_only``
     - a read-only port never asks for a write
   * - ``a_request_held``
     - a request that is not taken is held unchanged in the next cycle, or
       ``i_flush`` is high
   * - ``a_granted_within_eight``
     - a head that does not wait is granted within eight cycles
   * - ``a_granted_within_bound``
     - every entry is granted within 128 cycles of its handshake
   * - ``a_same_word_in_order``
     - no entry is granted while an older entry of another port on the same
       word is still waiting, when either of them writes. The age order is
       tracked apart from the wait flags, for every address
   * - ``a_grant_needs_free_head``
     - only heads that do not wait are granted
   * - ``a_waits_on_valid_only``
     - no entry waits on an empty one
   * - ``a_ready_with_room``
     - ``o_req_ready`` is high only when the skid has room
   * - ``a_read_returns_after_grant``
     - read data comes exactly ``GLB_RD_LATENCY`` cycles after a read grant,
       and at no other time
   * - ``a_no_ready_in_reset``, ``a_no_read_data_after_reset``
     - no ready during reset and no read data in the cycle after

We test the buffer alone in ``tb_bz_glb``. All eight ports issue random
reads, and the three writer ports also writes, mostly to 16 words of two hot
banks that move every few hundred cycles, with a load that also moves
between 20% and 100%. A reference memory in the testbench is updated at each
handshake, and every read must return that word, in order, at least four
cycles after its handshake. A word touched by two ports in one cycle is
unknown to the reads of that cycle. Reads that follow another port's write
of their word within four cycles are counted and must be frequent, because
they are the case that the same-word order protects. The testbench also
checks the access counter against the handshakes after two quiet spells,
a reset under traffic and an access in the first cycle after reset. The
quiet spells raise ``i_flush`` because they withdraw waiting requests. In a
streaming spell of 400 cycles each of the first eight ports (four with four
banks) requests every cycle in a bank of its own, and after 48 cycles every
one of them must be taken in every cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Result
   * - ``glb_banks32``
     - 32 banks, 40,000 cycles
     - pass, 53,978 reads checked, 1,693 of them right after another port's
       write, worst read latency 31 cycles, eight ports at one request per
       cycle while streaming
   * - ``glb_banks4``
     - 4 banks, 40,000 cycles
     - pass, 47,311 reads checked, 1,722 right after another port's write,
       worst read latency 31 cycles, four ports at one request per cycle
       while streaming
