Rillet-L2 interface specification
=================================

Rillet-L2 connects four compute units (CUs) to two DRAM ports and one host
port. Each CU talks to its own L1 tile over a valid/ready request channel and a
valid-only response channel. The L1 tiles reach four L2 banks through a
crossbar, and each pair of banks shares one AXI4 DRAM manager port. A host
manager port and an APB register port complete the block. This document gives
everything that can be seen at the ports, and it is the specification the
testbench and its reference model are written from.

There is one clock (``i_clk``, 320 MHz) and one synchronous, active-low reset
(``i_rst_n``). All ports are sampled on the rising edge.

Top-level ports
---------------

Per-CU signals are packed arrays indexed by CU number (``[N_CU-1:0]`` outer
dimension, four CUs). DRAM signals are indexed by port number (two ports).

.. list-table:: Compute-unit request (per CU)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_cu_req_valid``
     - 1
     - A request beat is presented
   * - ``o_cu_req_ready``
     - 1
     - The beat is accepted in a cycle where valid and ready are both high
   * - ``i_cu_req_warp``
     - 6
     - Warp, 0 to 47
   * - ``i_cu_req_tag``
     - 8
     - Opaque tag, returned in the response
   * - ``i_cu_req_op``
     - 3
     - 0 load, 1 store, 2 atomic, 3 fence, 4 to 7 reserved
   * - ``i_cu_req_aop``
     - 4
     - Atomic operation (table below), ignored for other opcodes
   * - ``i_cu_req_asize``
     - 1
     - Atomic size, 0 for 32 bits, 1 for 64 bits
   * - ``i_cu_req_scope``
     - 2
     - 0 workgroup, 1 device, 2 system, 3 reserved
   * - ``i_cu_req_sem``
     - 2
     - 0 relaxed, 1 acquire, 2 release, 3 acq_rel
   * - ``i_cu_req_addr``
     - 40
     - Physical address; bits 6 to 0 are ignored, so this names a 128 B line
   * - ``i_cu_req_sectors``
     - 4
     - Sector mask, bit n for bytes 32n to 32n+31 of the line
   * - ``i_cu_req_half``
     - 1
     - Half-line of this beat (0 for sectors 0 and 1, 1 for sectors 2 and 3)
   * - ``i_cu_req_last``
     - 1
     - Last beat of the request
   * - ``i_cu_req_be``
     - 64
     - Byte mask of this beat, bit n for byte n of the half-line
   * - ``i_cu_req_data``
     - 512
     - Data of this beat, byte n in bits 8n+7 to 8n

.. list-table:: Compute-unit response (per CU)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_cu_rsp_valid``
     - 1
     - A response beat is present; there is no ready
   * - ``o_cu_rsp_warp``
     - 6
     - Warp of the request
   * - ``o_cu_rsp_tag``
     - 8
     - Tag of the request
   * - ``o_cu_rsp_half``
     - 1
     - Half-line this beat carries
   * - ``o_cu_rsp_err``
     - 1
     - The request failed (see Errors)
   * - ``o_cu_rsp_last``
     - 1
     - Last beat of the response
   * - ``o_cu_rsp_data``
     - 512
     - Data, byte n of the half-line in bits 8n+7 to 8n

The DRAM ports (``o_dram_*``/``i_dram_*``, two of each) and the host port
(``o_host_*``/``i_host_*``) are AXI4 managers with 40-bit addresses and 256-bit
data, named after the AXI signals (``o_dram_arvalid``, ``i_dram_rdata`` and so
on). The DRAM ports have 6-bit IDs and the host port 7-bit IDs. AxLOCK is 0,
AxCACHE is ``0011``, AxPROT and AxQOS are 0. There are no user or region
signals.

The APB port is APB4 with a 12-bit address and 32-bit data
(``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr``,
``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``, ``o_apb_prdata``,
``o_apb_pready``, ``o_apb_pslverr``). ``o_irq`` is level sensitive.

Addresses
---------

A line is 128 B and holds four 32 B sectors. The line address is
``LA = addr[39:7]``, 33 bits. The L2 bank of a line is

``bank = LA[1:0] ^ LA[3:2] ^ LA[5:4] ^ ... ^ LA[31:30] ^ {1'b0, LA[32]}``

so consecutive lines rotate over all four banks, and a power-of-two stride of
four or more lines does not pile onto one bank. Banks 0 and 1 use DRAM port 0,
banks 2 and 3 use DRAM port 1. Inside a bank the set is ``LA[7:2]`` (64 sets,
16 ways) and the tag ``LA[32:8]``. The L1 set is ``LA[5:0]`` (64 sets, 4 ways).

For example, address ``0x00_0000_0180`` has ``LA = 3`` and goes to bank 3, on
DRAM port 1. Address ``0x00_0000_0380`` has ``LA = 7``, so
``bank = 3 ^ 1 = 2``.

Requests
--------

A request is one or more beats. Every beat of a request carries the same warp,
tag, opcode, atomic fields, scope, semantic, address and sector mask. The CU
keeps a beat stable from the cycle it raises valid until the beat is accepted.

.. list-table:: Beats of a request
   :header-rows: 1

   * - Opcode
     - Beats
     - Data and byte mask
   * - Load
     - One, half = 0, last = 1
     - Ignored
   * - Store
     - One for each half-line the sector mask touches, half 0 first, last on
       the final beat. Idle cycles may separate the two beats. The beat that
       follows the first beat is taken as the second beat, so no beat of
       another request may come between them
     - The bytes to write, under the byte mask
   * - Atomic
     - One, half = the half holding its word, last = 1
     - Operand in the word's lanes; CAS compare value at the same offset in the
       other sector of the half
   * - Fence
     - One, half = 0, last = 1
     - Ignored, as are the address and sector mask

A load reads whole sectors, so its byte mask is ignored. A store writes exactly
the bytes under its byte masks, and a sector in its mask whose byte mask is zero
is written with nothing. An atomic names one naturally aligned 4-byte
(``asize`` 0) or 8-byte (``asize`` 1) word: its sector mask has exactly the one
bit of the word's sector, ``half`` is that sector's half, and its byte mask
covers exactly the word's bytes.

.. list-table:: Atomic operations (``aop``)
   :header-rows: 1

   * - Code
     - Operation
     - New value
   * - 0
     - add
     - old + operand (modulo the size)
   * - 1, 2
     - smin, smax
     - signed minimum, maximum
   * - 3, 4
     - umin, umax
     - unsigned minimum, maximum
   * - 5, 6, 7
     - and, or, xor
     - bitwise
   * - 8
     - exchange
     - operand
   * - 9
     - CAS
     - operand if old equals the compare value, else old
   * - 10
     - FP32 add (``asize`` 0 only)
     - IEEE 754 binary32 sum, round to nearest even, subnormals kept
   * - 11
     - FP16x2 add (``asize`` 0 only)
     - two independent binary16 sums in the low and high halves of the word
   * - 12 to 15
     - reserved
     -

The NaN results of the FP adds match Berkeley SoftFloat 3 built for RISC-V
(default NaN ``0x7FC00000`` and ``0x7E00``). Exception flags are not reported.

Responses
---------

Every request gets exactly one response, and a store's response is its
acknowledgment. A load returns one beat for each half-line its sector mask
touches, in ascending half order, with the data of its requested sectors. Bytes
of sectors it did not request are undefined. A store, an atomic and a fence
return one beat with ``last`` set. An atomic's beat carries the word's old value
in the word's lanes, with ``half`` set to the word's half. A store's or fence's
beat has ``half`` 0 and undefined data. An error response is one beat with
``err`` and ``last`` set, whatever the opcode, and its half and data are
undefined.

Beats of different responses can interleave on a port, and responses can
return in any order, also within one warp. The response carries no ready, so a
CU must always be able to take a beat.

CU contract
-----------

The block relies on these rules, and the testbench checks that its CU models
follow them.

* A request is held stable until accepted, and its beats follow the table above.
* A warp does not reuse a tag while a request of that warp with the same tag is
  outstanding.
* After a warp issues an acquire (a load-acquire, an atomic with acquire or
  acq_rel semantic) or any fence, it issues nothing more until that request's
  response. A store-release does not block the warp.

Scopes and semantics
--------------------

Workgroup-scope loads look up the L1 of their CU and fill it on a miss. Device-
and system-scope loads bypass the L1 and read the L2. Stores and atomics of
every scope are written through to the L2, and the L1 never holds store data.
Any store, atomic, device-scope load or system-scope load removes the L1 copy of
the sectors it touches in its own CU's L1.

A release waits until every older store and atomic of its warp has been
acknowledged and every older load of its warp has been taken by its L2 bank,
whatever the release's scope. A release fence then responds. A store-release is
held in the tile until that condition holds and is then written like a store,
while younger requests of its warp flow past it. An acquire, after its own
access, clears the L1 of its CU when its scope is device or system, and then
responds. A system-scope acquire also advances the generation of the host window
(see Host port and system scope), and it advances the generation in every bank
before it clears the L1. An acq_rel access does its release part first.


Memory ordering
---------------

This section defines which values a load may return. It is what the reference
model checks. A request is *accepted* in the cycle its last beat is accepted,
and it *responds* in the cycle its last response beat is presented.

The L2 is the point of coherence. Every store and atomic is *performed* at its
L2 bank at one point between its acceptance and its response, and all the bytes
of one line that it writes change at that point. Device- and system-scope loads
and atomics read the L2 at one point between their acceptance and their
response. Stores and atomics to one byte are performed in one order, which is
fixed by these rules and is otherwise free:

#. Requests of one CU to one line reach the L2 in the order they were accepted,
   whatever their warps and opcodes. The one exception is a store-release,
   which is held in the tile and reaches the L2 only when its release condition
   holds. Requests of other warps can pass it, while the requests of its own
   warp to its line wait behind it.
#. A store or atomic whose response was presented before another request was
   accepted is performed before that request reaches the L2.

A workgroup-scope load returns, for each sector, either what the L2 held at one
point between the sector's last *refresh point* and the load's response, or the
same as a bypass load would. That point is never before a store or atomic of
the same CU to the sector that was accepted before the load, because such a
store is itself a refresh point and reaches the L2 ahead of the load's fetch. The refresh points of a sector in one CU's L1 are
reset, the acceptance of any store, atomic or bypass load of that CU that
touches the sector, and the response of a device- or system-scope acquire of
that CU. A sector read from the L1 by one load is never older than its last
refresh point, and different sectors of one load can come from different
points.

From these rules a load L of CU ``c`` to byte ``b`` may return the value of a
store S (or the initial value) when all of the following hold:

* S was accepted before L responded.
* S is not a store of CU ``c`` to L's line accepted after L.
* No store S2 to ``b`` that L must see is known to follow S. L must see S2 when
  S2 responded before L was accepted (bypass loads) or before the sector's last
  refresh point before L (workgroup loads), or when S2 is a store of CU ``c``
  to L's line accepted before L. A store-release or release atomic of another
  warp of CU ``c`` is the exception to the last rule until it responds,
  because the tile can still hold it when L passes. S2 is known to follow S
  when S responded before S2 was accepted, or when both are stores of one CU
  to one line, S was accepted first and S is not a release held in the tile.
* L is not older than a release of its warp that was performed before S was
  accepted (for a release fence, that responded before S was accepted).

The same rules apply to the old value returned by an atomic, which reads as a
bypass load at the point where it is performed. A release or acq_rel atomic is
performed when the tile releases it, so stores of other warps of its CU that
were accepted after it can be performed first and its old value can include
them. Atomics to one address are
serialized, so the old values they return form one chain in which each atomic
sees the result of the one before it. A load after a device-scope acquire of
its warp never returns data older than a store whose release was acknowledged
before the acquire read its flag. The reference model applies these rules per
byte.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two stores of one CU to one byte
     - Performed in acceptance order
   * - Two stores of different CUs to one byte, neither responded before the
       other was accepted
     - Either order; every later load that must see both sees the one
       performed last
   * - A store and a later load of the same CU to one line, any warps
     - The load sees the store or a later value
   * - A load and a later store of the same CU to one line
     - The load never sees that store
   * - A workgroup load while another warp of the CU has a fetch for the same
       sector in flight
     - It joins that fetch (up to eight warps) unless a store, atomic or
       bypass load of the CU touched the sector after the fetch was sent, in
       which case it sends a fetch of its own
   * - A store of the CU to a sector with a workgroup fetch in flight
     - The fetch still answers the loads already waiting on it, but its data is
       not kept in the L1
   * - Loads of different CUs to one line
     - Order free, all served
   * - A load to a line whose dirty copy is being written back to DRAM
     - Waits for the write response, then reads the line again
   * - A full read of a sector that holds only part of its bytes (after a
       partial store)
     - The missing bytes are fetched and merged, and the stored bytes are kept
   * - Atomics of any CUs to one word
     - Serialized, one chain of old values
   * - Release fences of several warps of one CU whose conditions hold in the
       same cycle
     - Answered one per cycle on the CU port. The latency of a release
       fence counts from the later of its acceptance and its last older
       acknowledgment. A fence whose last older acknowledgment has just left
       is answered first, and one that arrives with nothing to wait for is
       answered at once while no other fence is ready, both in three cycles.
       The others go round robin, and no ready fence waits for more answers
       than its CU has other warps. The port turns a fence answer away for a
       cycle after two in a row while other beats wait, so fences that
       become ready together can miss the four cycles. With twelve warps of
       a CU releasing, each fence after a store of its own, a fence is
       answered within 21 cycles, and ``test_target_fence_latency_warps``
       (``make test``) holds the design to that. The measured cases are
       given in the verification note (Fence latency of several warps)
   * - Requests meeting in a full queue
     - Wait; responses always drain, so nothing deadlocks

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Effect at the ports
   * - Malformed request
     - One error response, no other effect
   * - AXI read error (RRESP not OKAY) on a DRAM fetch
     - An error on one beat fails only that beat's sector. That sector is not
       installed, and the other sectors of the burst are installed. Every load
       or atomic waiting on a failed sector gets one error response and is not
       performed, so such an atomic writes nothing and is not counted in
       ``ATOMICS``. A load that shares an L1 fetch with a failed sector gets
       the error response too. A later request fetches again
   * - AXI write error on a write-back
     - The line's data is lost; no response carries an error
   * - AXI read error on a host fetch
     - As for a DRAM fetch, logged as ``HOST_READ``
   * - AXI write error on a write-through
     - The store's or atomic's response carries the error bit, logged as
       ``HOST_WRITE``

A request is malformed when any of these holds: a reserved opcode, a reserved
atomic operation, an FP add with ``asize`` 1, scope 3, a warp of ``N_WARP`` or
more (48, or 8 at the layout sizes of Synthesis and timing, Layout sizes), an
empty sector mask on a load, store or atomic, a store byte mask outside its
sectors, an atomic that is not exactly one naturally aligned word of its size
inside its one sector, an acquire or acq_rel store, a release or acq_rel load,
or a fence with relaxed semantic.

DRAM ports
----------

A bank fetches the missing sectors of a line as one INCR burst of 32 B beats
(AxSIZE 5, AxLEN 0 to 3) starting at the first missing sector. Read IDs are
``{bank[0], MSHR index[4:0]}`` and up to 32 reads of each bank can be
outstanding, so up to 64 per port. Two reads with one ID are issued only for
one line, and the block accepts read data of different IDs interleaved. A dirty
line leaves as one 4-beat INCR write from the line base, with a strobe for
every byte that holds dirty data (a beat can have no strobe set). Write IDs are
``{bank[0], 3'b000, entry[1:0]}``. The block never reads a line while a write of
that line is outstanding on its port. RREADY and BREADY are normally high.

Reset
-----

Reset is synchronous. From the first rising edge that samples ``i_rst_n`` low,
every ready output is low, and it stays low while ``i_rst_n`` is low. A
handshake that completes on that first edge is abandoned on both sides, because
the blocks attached to the ports are reset at the same edge. After reset the L2 banks
clear their tags, which takes one cycle per L2 set (64 cycles, or 16 at the
layout sizes), and ``o_cu_req_ready`` stays low until that has ended. A request
presented in the first cycle after reset is held by the CU and accepted once
ready rises. Reset abandons everything in flight: no
response is presented for a request accepted before reset, and the L1 and L2
contents, including dirty lines not yet written back, are lost. The DRAM, host
and CU models are reset with the block.

Host port and system scope
--------------------------

The host window is a range of line addresses whose memory lives behind the
host port instead of DRAM. A line is a *window line* when ``WIN_CTRL.ENABLE``
is 1 and its line address lies between ``WIN_BASE`` and ``WIN_LIMIT``, both
included. The L2 caches window lines like any other line, with three
differences: a miss fetches from the host port, a store or atomic is written
through to the host port and acknowledged only after the host's write
response, and the L2 copy is dropped lazily after every system-scope acquire
by a 4-bit *generation*. Window lines are never dirty and never written to
DRAM. The L1 treats window lines like any other line.

Fetches from the host look like DRAM fetches: one INCR burst of 32 B beats
(AxSIZE 5, AxLEN 0 to 3) for the span of missing sectors, with ARID
``{bank[1:0], MSHR index[4:0]}``. Up to 32 reads of each bank can be
outstanding, two reads with one ID are issued only for one line, and read data
of different IDs can be interleaved. The fetched bytes merge only into bytes
that are not valid, as for DRAM.

Write-through
~~~~~~~~~~~~~

A store or atomic to a window line is performed at the L2 like any other, and
its bank then writes the bytes it changed to the host: one 4-beat INCR write
from the line base (AWLEN 3, AWSIZE 5) whose strobes cover exactly the bytes
that the store wrote, or the word that the atomic wrote. All write-throughs of
one bank use AWID ``{bank[1:0], 5'b00000}`` and are issued in the order they
were performed, so the host completes them in that order. Write-throughs of
different banks are not ordered with each other.

The response of a window store or atomic (the store's acknowledgment, or the
atomic's old value) is presented only after the write response of its
write-through has returned. A release therefore completes only once the host
holds every older window store of its warp. With an error write response the
response carries the error bit, ``HOST_WRITE`` is logged, and the L2 copy
keeps the written bytes. Window atomics are atomic among the compute units,
not against the host.

Generations
~~~~~~~~~~~

The block keeps a current generation G (``GENERATION``, 0 after reset). Every
window line carries the generation that was current when it was allocated.
A system-scope acquire (a load-acquire, an acquire or acq_rel atomic, or an
acquire or acq_rel fence, each with scope 2) *advances* the generation to G+1
modulo 16 after its own access, waits until every bank uses the new value, and
only then clears its L1 and responds. Acquires of several compute units that
wait at the same time can share one advance, but every acquire's advance
happens after the acquire asked for it.

A request that looks up a window line of another generation finds it *stale*:
the bank clears the whole line, so that no byte of the old copy survives, and
the request continues as a miss (a fetch from the host) or an allocating store.
One exception keeps a polling loop from starving: a load or atomic that was
already waiting for a host fetch of its line when the generation advanced is
served once from that fetch, even though the line it fills is stale.

From these rules, a load or atomic of a warp whose system-scope acquire
responded before the load was accepted returns, for every byte of a window
line, the host memory's value at some point after that acquire was accepted,
or the value of a store of the compute units that the memory-ordering rules
allow. A host write that completed before the acquire was accepted is
therefore seen.

A generation value is used again only after every line that still carries it
has been cleared. A *scrubber* in each bank walks the 64 sets and clears stale
window lines, using pipeline slots that nothing else wants. A value is free
again after a sweep of every bank that began once the value had retired and
once no host fetch allocated under it was still outstanding. If the next value
is not free, the advance waits, and while it waits the scrubbers take priority
over requests, so a sweep takes at most a few hundred cycles. ``SCRUB_STATUS``
shows the sweeping banks and a waiting advance.

Changing the window
~~~~~~~~~~~~~~~~~~~

Every L2 line records at allocation whether it was a window line. A request
that finds its line cached with the other kind (because the window was moved or
switched since) evicts the line first, writing it back to DRAM if it is dirty,
and then continues as a miss or an allocating store of the new kind. A write to
``WIN_CTRL`` waits for the window traffic in flight (see Host window
registers), so no fetch or write-through crosses a change of the window.

Where window requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two window stores of one bank
     - Written through in the order they were performed at the L2
   * - A host fetch of a line with a write-through still outstanding
     - The fetch waits until that write-through's write response has returned
   * - A load of a window line with a write-through outstanding that it hits
     - Served from the L2, which already holds the store's bytes
   * - A host write and a compute-unit store to one byte
     - Order free; a load after a later system-scope acquire returns one of the
       two
   * - Read error on a host fetch
     - As for DRAM, with cause ``HOST_READ``
   * - A system-scope acquire while the next generation is not yet free
     - Waits for the scrubbers; no request is lost or answered twice

The host port's RREADY and BREADY are normally high, and its valids are low
while reset is asserted.

Registers
---------

The APB port reaches a block of 32-bit registers at word-aligned byte
addresses. An access completes in its first access cycle, except a write to
``WIN_CTRL`` (see Host window registers). A read returns the register as it was
at the end of the setup cycle. A write takes effect at the end of its last
access cycle and changes only the bytes whose PSTRB bit is set. PPROT is
ignored, and PREADY is low while reset is asserted.

The access has no effect and ends with PSLVERR for an address that holds no
register (every address that is not a multiple of four is one of them), for a
write to a read-only register, and for a write to the window base or limit
while the window is enabled. PRDATA is zero on a write and whenever PSLVERR is
set. Reserved bits read as zero and ignore writes. The software register header
``rl_regs.h`` gives these offsets, masks and shifts.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x524C0100
     - Project code ``RL`` (0x524C) in bits 31 to 16, major version in bits 15
       to 8, minor version in bits 7 to 0 (version 1.0)
   * - 0x010, 0x014
     - ``WIN_BASE_LO``, ``WIN_BASE_HI``
     - RW, refused while enabled
     - 0
     - First line of the host window: address bits 31 to 7 in bits 31 to 7 of
       the low word, address bits 39 to 32 in bits 7 to 0 of the high word
   * - 0x018, 0x01C
     - ``WIN_LIMIT_LO``, ``WIN_LIMIT_HI``
     - RW, refused while enabled
     - 0
     - Last line of the host window, laid out like the base
   * - 0x020
     - ``WIN_CTRL``
     - RW, held
     - 0
     - Bit 0 ``ENABLE``
   * - 0x024
     - ``GENERATION``
     - RO
     - 0
     - Bits 3 to 0: current generation of the window lines
   * - 0x028
     - ``SCRUB_STATUS``
     - RO
     - 0
     - Bits 3 to 0: the scrubber of bank n is sweeping. Bit 8: a generation
       advance waits for a sweep
   * - 0x030
     - ``ERR_STATUS``
     - W1C
     - 0
     - Bits 5 to 1: bit n is set by an error of cause n
   * - 0x034
     - ``ERR_CAUSE``
     - RO
     - 0
     - Bits 2 to 0: cause of the first error, 0 when none is logged
   * - 0x038, 0x03C
     - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - RO
     - 0
     - Address of the first error: bits 31 to 0 in the low word, bits 39 to 32
       in bits 7 to 0 of the high word
   * - 0x040
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 5 to 1: bit n lets cause n raise ``o_irq``
   * - 0x080
     - ``CNT_CTRL``
     - RW
     - 0
     - Bit 0 ``CLEAR``: writing 1 clears every counter and
       ``RELEASE_WAIT_MAX``, reads as 0. Bit 1 ``FREEZE``: the counters and
       ``RELEASE_WAIT_MAX`` hold while it is set
   * - 0x100 to 0x164
     - Counters
     - RO
     - 0
     - Thirteen 64-bit counters (see Counters)
   * - 0x170
     - ``RELEASE_WAIT_MAX``
     - RO
     - 0
     - Bits 15 to 0: longest release wait reported by a scope engine, in
       cycles (see Counters)

Host window registers
~~~~~~~~~~~~~~~~~~~~~

The window holds every line whose line address LA lies between the base and
the limit, both included, so it is empty when the limit is below the base. For
example, a 4 GiB window at 512 GiB (``0x80_0000_0000`` to
``0x80_FFFF_FFFF``) is set up by writing 0 to ``WIN_BASE_LO``, 0x80 to
``WIN_BASE_HI``, 0xFFFFFF80 to ``WIN_LIMIT_LO``, 0x80 to ``WIN_LIMIT_HI`` and
then 1 to ``WIN_CTRL``.

The base and limit can be written only while ``ENABLE`` is 0. A write to
``WIN_CTRL`` with PSTRB bit 0 set is held with PREADY low until no window fetch
or write-through is outstanding. While it waits, the banks hold back new window
fetches and write-throughs, so the write completes once those already
outstanding have finished, and it always takes at least two access cycles. A
write to ``WIN_CTRL`` without PSTRB bit 0 changes nothing and is not held.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Error causes
   :header-rows: 1

   * - Cause
     - Name
     - Reported by
     - Reported
     - Address
   * - 1
     - ``MALFORMED``
     - L1 tile, malformed request
     - 1 cycle after its accepted last beat
     - Request address, all 40 bits as presented on its last beat
   * - 2
     - ``DRAM_READ``
     - L2 bank, AXI read error on a DRAM fetch
     - 2 cycles after the R beat with the error
     - Base address of the line (bits 6 to 0 zero)
   * - 3
     - ``DRAM_WB``
     - L2 bank, AXI write error on a write-back
     - 3 cycles after the B beat with the error
     - Base address of the line (bits 6 to 0 zero)
   * - 4
     - ``HOST_READ``
     - Read error on a host fetch
     - 3 cycles after the R beat with the error
     - Base address of the line (bits 6 to 0 zero)
   * - 5
     - ``HOST_WRITE``
     - Write error on a write-through
     - 4 cycles after the B beat with the error
     - Base address of the line (bits 6 to 0 zero)

A bank reports one error a cycle, DRAM read errors first, then host read
errors, then write-back errors. It takes a host R beat only in a cycle in which
it takes no DRAM R beat. A host read or write-back error can therefore be
reported later than the table gives, and while it waits, a later error of the
same cause at that bank is dropped.

An error sets its bit in ``ERR_STATUS`` at the end of the cycle after it is
reported. Writing 1 to a bit clears it, and an error reported while the clear
is being written still sets its bit afterwards. A clear that leaves no status
bit set takes effect before such an error, so that error is captured. When the
status goes from all clear to any bit set, ``ERR_CAUSE`` and the ``ERR_ADDR``
words capture that error. They keep it until every status bit has been
cleared, and then read 0.

Several errors can be reported in one cycle. All of their bits are set, and the
capture takes the first of them in this order: tiles 0 to 3, banks 0 to 3, then
the system-scope unit. For example, a malformed request at tile 2 and a
write-back error at bank 1 in the same cycle, with the status clear, set bits 1
and 3 and capture cause 1 with the request's address.

``o_irq`` is high while some bit is set in both ``ERR_STATUS`` and
``IRQ_ENABLE``. It is registered, so it follows a change of either register one
cycle later.

Counters
~~~~~~~~

.. list-table:: Counters
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CYCLES``
     - Clock cycles out of reset, the first one included
   * - 0x108 + 8n
     - ``CU_BEATS`` n
     - Response beats on CU port n (cycles with ``o_cu_rsp_valid[n]`` high)
   * - 0x128 + 8n
     - ``DRAM_R_BEATS`` n
     - R beats on DRAM port n (RVALID and RREADY high)
   * - 0x138 + 8n
     - ``DRAM_W_BEATS`` n
     - W beats on DRAM port n (WVALID and WREADY high)
   * - 0x148 + 8n
     - ``ATOMICS`` n
     - Atomics performed by bank n

Each counter has its low word at its offset and its high word 4 bytes above.
A read of a low word also copies the high word of the same counter, taken in
the same cycle, into a shadow register, and a read of any high word returns the
shadow. Software reads the low word first and the high word next, and gets one
consistent value. For example, a counter at 0x1_FFFFFFF0 that wraps its low
word between the two reads returns 0xFFFFFFF0 and then 1, never 2.

An event presented in cycle n is counted at the end of cycle n+1, so a read
whose setup cycle is n+2 or later includes it. ``RELEASE_WAIT_MAX`` takes a
release wait one cycle later than a counter takes an event: a wait reported in
cycle n is taken at the end of cycle n+2, and a read whose setup cycle is n+3
or later includes it.

``CYCLES`` counts one event in every cycle out of reset, the first one
included. We number those cycles from 0, where cycle 0 is the cycle that ends
with the first rising edge that samples ``i_rst_n`` high. With no ``CNT_CTRL``
write since reset, a read of ``CYCLES`` whose setup cycle is cycle s returns
s-1 (the events of cycles 0 to s-2), and a read whose setup cycle is cycle 0
or 1 returns 0. Put another way, the read returns one less than the number of
rising edges that sampled ``i_rst_n`` high before its setup cycle began. For
example, when edge 9 samples ``i_rst_n`` low and edge 10 and every later edge
sample it high, cycle 0 ends at edge 10, and a read whose setup cycle ends at
edge 110 (cycle 100) returns 99. Every reset starts the count again from 0.

A ``CNT_CTRL`` write acts from the events of its own last access cycle on. The
``FREEZE`` value written applies to those events and later ones, and to
release waits in the same way. While ``FREEZE`` applies, ``RELEASE_WAIT_MAX``
holds and the waits reported meanwhile are dropped, so they are not taken when
``FREEZE`` is cleared again. For example, a write that sets ``FREEZE`` and
whose last access cycle is cycle a drops every wait reported in cycle a or
later, and still takes a wait reported in cycle a-1 (at the end of cycle a+1).
A write that clears ``FREEZE`` in its last access cycle b takes the waits
reported in cycle b and later. With ``CLEAR``, every counter and
``RELEASE_WAIT_MAX`` are 0 at the end of the following cycle, the events of
the last access cycle are lost, and later events are counted. Because a wait
is taken a cycle after an event would be, the waits reported in the last
access cycle and in the cycle before it are lost, and those reported from the
next cycle on are taken.

Performance
-----------

Each bank looks up one request a cycle and sends one 64 B response beat a
cycle. A four-sector load needs two beats, so the peak for four ports
streaming four-sector loads to resident lines is 256 B a cycle. A stream of
one-sector loads is held to half of that (128 B a cycle) by the single lookup
a cycle per bank. Both are design peaks. The verification note (Targets)
describes how ``make test`` measures the hit bandwidth against the first, and
the Rillet-L2 README (Measured results) gives the figure.
