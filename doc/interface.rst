==================================
Malkoha-HN Interface Specification
==================================

=====================================================================================================
1 Overview
=====================================================================================================

Malkoha-HN is the home node for 1/32 of physical memory on a mesh of 64 caching cores and 8 I/O
requesters. The slice is the point of coherence and serialization for the lines it owns. It tracks
the lines held by the cores in a snoop-filter directory of 2,048 sets of 16 ways, with a 64-entry
victim directory for set overflow, and removes or downgrades copies with snoops. It reads and writes
memory through one AXI4 master and executes atomic operations at home. One design serves all 32
positions on the mesh, and the slice index and node ID are strap pins.

A request takes one of 64 trackers. Requests to the same line are served one at a time in the order
in which they were accepted, and requests to different lines proceed in parallel. When every tracker
is busy, a request is refused with RetryAck and resent later with a credit. Registers are reached
through an APB4 slave, and one interrupt output reports errors.

The slice runs on one clock (``clk``) with one active-low asynchronous reset (``rst_n``). This
document defines what is seen at the ports and registers of ``mhn_top`` and is the reference for
the transaction-level model and the tests.

1.1 Configurations
------------------

One RTL source is built in the configurations below. The product configuration is the default. The
others are selected by the macros ``MHN_CFG_PNR`` and ``MHN_CFG_PROOF``. The message set, the flows
and the registers are the same in every configuration.

==================== =========== ======== ============== =============== ==========================================
Use                  Sets x ways Trackers Victim entries CompAck entries Notes
==================== =========== ======== ============== =============== ==========================================
Product, make synth  2048 x 16   64       64             16              8 banks of 256 rows, 56 macros
Layout (make pnr)    256 x 16    16       16             8               2 banks of 128 rows, 30 macros, 29-bit tag
Formal proof         4 x 2       4        4              2               2 banks of 2 rows in flip-flops
Protocol model       1 x 1       2        1              1               Three cores, one I/O requester, two lines
==================== =========== ======== ============== =============== ==========================================

In the reduced configurations the tracker index, and with it the DBID and the ARID, ranges over the
smaller tracker count. Snoop TxnIDs of back-invalidation slots stay at 64 to 71.

=====================================================================================================
2 Ports
=====================================================================================================

Every input is sampled and every output changes on the rising edge of ``clk``. Directions are given
from the slice.

2.1 Clock, reset, straps and interrupt
--------------------------------------

The table below lists the clock, reset, strap and interrupt ports.

==================== ===== ========= ==============================================================
Port                 Width Direction Meaning
==================== ===== ========= ==============================================================
``clk``              1     in        Clock of the whole slice (384 MHz target)
``rst_n``            1     in        Reset, active low, asserted asynchronously and released
                                     through a two-stage synchronizer (section 12)
``strap_slice_idx``  5     in        Slice index, the value of the address hash that this slice
                                     owns. Static while out of reset.
``strap_node_id``    7     in        Node ID of the slice on the mesh. Static while out of reset.
``irq_err``          1     out       Error interrupt, active high, level (section 11)
==================== ===== ========= ==============================================================

2.2 Message channels
--------------------

The six message channels are listed below. Each has a valid, a ready and a flit whose layout is
given in section 3.

======================= ===== ========= ============================================================
Port                    Width Direction Meaning
======================= ===== ========= ============================================================
``req_in_valid``        1     in        REQ: a request flit is offered
``req_in_ready``        1     out       REQ: the slice takes the flit
``req_in_flit``         82    in        REQ flit
``snp_out_valid``       1     out       SNP: a snoop flit is offered
``snp_out_ready``       1     in        SNP: the mesh takes the flit
``snp_out_flit``        82    out       SNP flit
``rsp_in_valid``        1     in        RSP in: a response flit is offered
``rsp_in_ready``        1     out       RSP in: the slice takes the flit
``rsp_in_flit``         40    in        RSP flit
``rsp_out_valid``       1     out       RSP out: a response flit is offered
``rsp_out_ready``       1     in        RSP out: the mesh takes the flit
``rsp_out_flit``        40    out       RSP flit
``dat_in_valid``        1     in        DAT in: a data flit is offered
``dat_in_ready``        1     out       DAT in: the slice takes the flit
``dat_in_flit``         328   in        DAT flit
``dat_out_valid``       1     out       DAT out: a data flit is offered
``dat_out_ready``       1     in        DAT out: the mesh takes the flit
``dat_out_flit``        328   out       DAT flit
======================= ===== ========= ============================================================

A flit is transferred in a cycle in which valid and ready are both high. Once valid is asserted,
the flit and valid stay unchanged until the transfer. Valid never depends on ready in the same
cycle, and ready may depend on valid. The slice applies these rules to its outputs and relies on
them at its inputs.

``rsp_in_ready`` and ``dat_in_ready`` are low in the first cycle after reset and high in every
cycle from the second (section 12), because the slice reserves room for every response and data
flit before it asks for it. ``req_in_ready`` is low until the scrub is done, and afterwards only
while a RetryAck or error Comp of an earlier request is waiting for RSP out. At most one request is
taken per cycle.

Memory read data is either streamed from the R channel to DAT out or sent later from the data
buffer. When flits of both kinds wait for DAT out, they are sent one flit of each kind in turn.

2.3 AXI4 master
---------------

The AXI4 master ports are listed below. The slice issues only full-line accesses: an INCR burst of
two 32-byte beats at the line address, with bytes 0 to 31 of the line in the first beat.

======================= ===== ========= ============================================================
Port                    Width Direction Meaning
======================= ===== ========= ============================================================
``m_axi_awvalid``       1     out       Write address valid
``m_axi_awready``       1     in        Write address ready
``m_axi_awid``          6     out       Write ID, 0 to 15
``m_axi_awaddr``        48    out       Line address, bits 5:0 zero
``m_axi_awlen``         8     out       Constant 1 (two beats)
``m_axi_awsize``        3     out       Constant 3'b101 (32 bytes)
``m_axi_awburst``       2     out       Constant 2'b01 (INCR)
``m_axi_awlock``        1     out       Constant 0
``m_axi_awcache``       4     out       Constant 4'b0011 (normal, non-cacheable, bufferable)
``m_axi_awprot``        3     out       Constant 3'b000
``m_axi_awqos``         4     out       Constant 0
``m_axi_wvalid``        1     out       Write data valid
``m_axi_wready``        1     in        Write data ready
``m_axi_wdata``         256   out       Write data
``m_axi_wstrb``         32    out       Write strobes
``m_axi_wlast``         1     out       High on the second beat
``m_axi_bvalid``        1     in        Write response valid
``m_axi_bready``        1     out       Write response ready
``m_axi_bid``           6     in        Write response ID
``m_axi_bresp``         2     in        Write response
``m_axi_arvalid``       1     out       Read address valid
``m_axi_arready``       1     in        Read address ready
``m_axi_arid``          6     out       Read ID, the tracker index of the read (the DBID of its
                                        request)
``m_axi_araddr``        48    out       Line address, bits 5:0 zero
``m_axi_arlen``         8     out       Constant 1 (two beats)
``m_axi_arsize``        3     out       Constant 3'b101 (32 bytes)
``m_axi_arburst``       2     out       Constant 2'b01 (INCR)
``m_axi_arlock``        1     out       Constant 0
``m_axi_arcache``       4     out       Constant 4'b0011 (normal, non-cacheable, bufferable)
``m_axi_arprot``        3     out       Constant 3'b000
``m_axi_arqos``         4     out       Constant 0
``m_axi_rvalid``        1     in        Read data valid
``m_axi_rready``        1     out       Read data ready
``m_axi_rid``           6     in        Read data ID
``m_axi_rdata``         256   in        Read data
``m_axi_rresp``         2     in        Read response
``m_axi_rlast``         1     in        High on the second beat
======================= ===== ========= ============================================================

W beats follow the order of the AW addresses. The W beats of a write may be issued before its AW
handshake, which AXI4 allows, and the memory must accept them. ``m_axi_wstrb`` is all ones except
in a WriteUniquePtl that writes only the bytes of the request (section 6.6). The memory may
interleave R beats of different IDs and must return the beats of one burst in order.
``m_axi_rready`` is low in the first cycle after reset (section 12). After that it may be low in a
cycle only if, in one of the two cycles before it, ``dat_out_valid`` was high or a DAT in flit was
accepted. R beats that go to DAT out wait while DAT out is stalled or carries CompData from a buffer
line, and R beats bound for a buffer line wait while a DAT in beat takes the write port of the line
store. ``m_axi_bready`` may be low. EXOKAY is treated as OKAY. A B response whose
``m_axi_bid`` has no outstanding write is ignored. Section 8.8 gives the order of accesses to one
line.

2.4 APB4 slave
--------------

The APB4 slave ports are listed below. Section 11 gives the registers.

======================= ===== ========= ============================================================
Port                    Width Direction Meaning
======================= ===== ========= ============================================================
``apb_psel``            1     in        Select
``apb_penable``         1     in        Access phase
``apb_pwrite``          1     in        Write (1) or read (0)
``apb_paddr``           12    in        Byte address, bits 1:0 ignored
``apb_pwdata``          32    in        Write data
``apb_pstrb``           4     in        Write strobes (section 11)
``apb_pprot``           3     in        Protection, ignored
``apb_pready``          1     out       High in every access phase from the second cycle after
                                        reset, so no wait states
``apb_prdata``          32    out       Read data, valid in the access phase of a read
``apb_pslverr``         1     out       Always low
======================= ===== ========= ============================================================

=====================================================================================================
3 Message set
=====================================================================================================

The slice exchanges messages with requesters on the six channels of section 2.2. REQ, RSP in and
DAT in come from requesters, and SNP, RSP out and DAT out go to them. Every flit carries a 7-bit
target node ID and a 7-bit source node ID. The slice puts ``strap_node_id`` in the source field of
every flit it sends, and ignores the target field of flits it receives. A flit is a packed
structure, and its fields are listed below from the most significant bit down.

3.1 Opcodes
-----------

The request opcodes are listed in the table below. The class column gives the requesters that may
send each opcode. The stash requests of section 14.1 (0x10 to 0x13) are also defined. Any other
value is an undefined opcode.

====== ================= ======== ==================================================================
Code   Request           Class    Purpose
====== ================= ======== ==================================================================
0x01   ReadShared        core     Read a line to hold it in SC, or UC when no other core holds it
0x02   ReadUnique        core     Read a line to hold it in UC
0x03   CleanUnique       core     Upgrade a held SC copy to UC
0x04   MakeUnique        core     Obtain UC without data, before a full-line write
0x05   Evict             core     Report that a clean line (UC or SC) was dropped
0x06   WriteBackFull     core     Write a dirty line (UD) back and drop it
0x07   ReadOnce          I/O      Read a snapshot of a line without caching it
0x08   WriteUniqueFull   I/O      Write a whole line
0x09   WriteUniquePtl    I/O      Write the bytes of a line marked by byte enables
0x0a   AtomicStore       any      Atomic operation at home, no value returned
0x0b   AtomicLoad        any      Atomic operation at home, old value returned
0x0c   AtomicSwap        any      Swap at home, old value returned
0x0d   AtomicCompare     any      Compare and swap at home, old value returned
====== ================= ======== ==================================================================

The atomic operations of AtomicStore and AtomicLoad are selected by the ``amo_op`` field. The table
below gives the codes. Operands and memory values are little-endian integers of the request size.

====== ======== ================================================================================
Code   Name     New memory value
====== ======== ================================================================================
0      ADD      old + operand, modulo 2^(8 x size in bytes)
1      CLR      old AND NOT operand
2      SET      old OR operand
3      EOR      old XOR operand
4      SMAX     the larger of old and operand as signed integers
5      SMIN     the smaller of old and operand as signed integers
6      UMAX     the larger of old and operand as unsigned integers
7      UMIN     the smaller of old and operand as unsigned integers
====== ======== ================================================================================

AtomicSwap writes the operand and ignores ``amo_op``. AtomicCompare writes the swap value only when
the old value equals the compare value, and ignores ``amo_op``.

The snoop opcodes are listed in the table below. Snoops go to cores only. Section 7 gives what each
snoop asks of a core in each state.

====== ================= ===========================================================================
Code   Snoop             Purpose
====== ================= ===========================================================================
0x1    SnpOnce           Return a copy of the line to home and keep the line unchanged
0x2    SnpUnique         Invalidate the line and return dirty data to home
0x3    SnpInvalidate     Invalidate the line without returning data
0x4    SnpSharedFwd      Forward a copy in SC to the requester and keep at most SC
0x5    SnpUniqueFwd      Forward the line with ownership to the requester and invalidate
====== ================= ===========================================================================

RSP in and RSP out share one opcode space, listed in the table below. A flit with an opcode that is
not listed for its direction is unexpected (section 9.4).

====== ================= ========= =================================================================
Code   Response          Direction Purpose
====== ================= ========= =================================================================
0x1    Comp              out       Completion without data
0x2    CompDBIDResp      out       Completion of WriteBackFull, asks for its data
0x3    DBIDResp          out       Asks for the data of an I/O write or an atomic
0x4    RetryAck          out       The request was not accepted and is owed a credit
0x5    CreditGrant       out       One credit for a resent request
0x8    CompAck           in        The requester received its completion
0x9    SnpResp           in        Snoop response without data
0xa    SnpRespFwded      in        Snoop response after forwarding data to the requester
====== ================= ========= =================================================================

The DAT opcodes are listed in the table below. CompData is sent by the slice and by a core that
forwards data. The other opcodes are sent to the slice.

====== ===================== ===================================================================
Code   Data message          Purpose
====== ===================== ===================================================================
0x1    CompData              Completion with data, to a requester
0x2    SnpRespData           Snoop response with data, to home
0x3    SnpRespDataFwded      Snoop response with data after forwarding, to home
0x4    CopyBackWrData        Data of a WriteBackFull
0x5    NonCopyBackWrData     Data of a WriteUniqueFull, WriteUniquePtl or atomic request
====== ===================== ===================================================================

The cache state carried in the Resp field is encoded as in the table below. UC is the state that
the architecture documents call E, and UD is M.

====== ====== ==========================================================================
Code   State  Meaning
====== ====== ==========================================================================
0      I      Invalid, or no copy held
1      SC     Shared clean
2      UC     Unique clean
3      UD     Unique dirty
4      SD     Shared dirty (never granted by the slice, read as dirty in CopyBackWrData)
====== ====== ==========================================================================

The error field takes the values below. The value 1 is not used.

====== ====== ==========================================================================
Code   Name   Meaning
====== ====== ==========================================================================
0      OK     No error
2      DERR   Data error: the data of this flit is not valid
3      NDERR  Non-data error: the request was not carried out, or memory decoded no target
====== ====== ==========================================================================

3.2 REQ flit
------------

A REQ flit is 82 bits wide with the fields below.

=========== ======= ================================================================================
Field       Bits    Meaning
=========== ======= ================================================================================
tgt_id      81:75   Target node (ignored by the slice)
src_id      74:68   Requester node ID
txn_id      67:60   Requester transaction ID
opcode      59:55   Request opcode
addr        54:7    Physical address PA[47:0]
size        6:4     Atomic operand size as log2 of bytes
amo_op      3:1     Atomic operation of AtomicStore and AtomicLoad
credited    0       The request uses a granted credit
=========== ======= ================================================================================

The requester chooses ``txn_id``. It must be unique among the requester's transactions that have
not completed, and the slice returns it in every response and CompData of the request. The slice
does not check it.

For every request other than an atomic, ``addr`` names the line by PA[47:6], PA[5:0] is ignored,
and ``size`` and ``amo_op`` are ignored. For an atomic, ``addr`` is the byte address of the operand
and must be aligned to the operand size. ``size`` is 0 to 3 (1 to 8 bytes) for AtomicStore,
AtomicLoad and AtomicSwap, and 1 to 4 (2 to 16 bytes) for AtomicCompare, where it gives the size of
the compare value and of the swap value each. Any other size, or an address that is not aligned, is
an illegal atomic size or alignment (section 9.1).

``credited`` is set only on a request that is resent after a RetryAck and uses a CreditGrant
(section 5.3).

3.3 SNP flit
------------

A SNP flit is 82 bits wide with the fields below.

=========== ======= ================================================================================
Field       Bits    Meaning
=========== ======= ================================================================================
tgt_id      81:75   Snooped core (0 to 63)
src_id      74:68   Slice node ID
txn_id      67:60   Snoop transaction ID: 0 to 63 is a tracker index, 64 to 71 is 64 plus a
                    back-invalidation slot
opcode      59:57   Snoop opcode
addr        56:15   Line address PA[47:6]
fwd_nid     14:8    SnpSharedFwd and SnpUniqueFwd: the requester to forward to
fwd_txn_id  7:0     SnpSharedFwd and SnpUniqueFwd: the TxnID of that request
=========== ======= ================================================================================

``fwd_nid`` and ``fwd_txn_id`` carry no meaning in the other snoops and must be ignored. A core
returns ``txn_id`` in its snoop response and, as the DBID, in a forwarded CompData.

3.4 RSP flit
------------

A RSP flit is 40 bits wide with the fields below. RSP in and RSP out use the same layout.

=========== ======= ================================================================================
Field       Bits    Meaning
=========== ======= ================================================================================
tgt_id      39:33   Target node
src_id      32:26   Source node
txn_id      25:18   Transaction ID (see the table of field values)
opcode      17:14   Response opcode
dbid        13:6    Data buffer ID: the tracker index of the request at the slice, or a CompAck
                    entry (section 6.9)
resp        5:3     Cache state
pass_dirty  2       The data or responsibility passed is dirty
err         1:0     Error
=========== ======= ================================================================================

3.5 DAT flit
------------

A DAT flit is 328 bits wide with the fields below. DAT in and DAT out use the same layout.

=========== ======= ================================================================================
Field       Bits    Meaning
=========== ======= ================================================================================
tgt_id      327:321 Target node
src_id      320:314 Source node
txn_id      313:306 Transaction ID (see the table of field values)
opcode      305:303 Data opcode
dbid        302:295 Data buffer ID: the tracker index of the request at the slice, or a CompAck
                    entry (section 6.9)
resp        294:292 Cache state
pass_dirty  291     The data is dirty and must be written to memory by the receiver of the
                    responsibility
err         290:289 Error of this flit
data_id     288     Beat index: 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
be          287:256 Byte enables: bit k marks byte k of the beat as valid
data        255:0   Beat data: byte k of the beat is data[8k+7:8k]
=========== ======= ================================================================================

A DAT message is two flits, one with ``data_id`` 0 and one with ``data_id`` 1, and every other field
except ``err``, ``be`` and ``data`` is the same in both. The two flits may be sent in either order,
and flits of different messages may be interleaved between them. This holds in both directions. A
receiver must accept both orders and complete a message only when both flits are in.

3.6 Field values of each message
--------------------------------

The table below gives the field values of every message the slice sends. In it, r is the requester,
t the TxnID of the request, n the tracker index that the request holds, a the DBID of a CompAck
entry (section 6.9), and b a back-invalidation slot. The slice sends ``pass_dirty`` 0 in every
message.

=============== ======== ======== ======== ======== ================== ==============================
Message         tgt_id   txn_id   dbid     resp     err                Notes
=============== ======== ======== ======== ======== ================== ==============================
Comp            r        t        n or a   granted  OK, or the write   Granted state UC for
                                           state    error of an I/O    CleanUnique and MakeUnique,
                                                    write or atomic    I otherwise. a only for
                                                                       CleanUnique and MakeUnique
Comp (refusal)  r        t        0        I        NDERR              Answer to a failed field
                                                                       check
CompDBIDResp    r        t        n        I        OK
DBIDResp        r        t        n        I        OK
RetryAck        r        t        0        I        OK
CreditGrant     r        0        0        I        OK                 Names no transaction
CompData        r        t        n or a   granted  per flit           ``be`` all ones, or the
                                           state    (section 9.2)      addressed bytes of an atomic.
                                                                       a only for ReadShared and
                                                                       ReadUnique, the same in both
                                                                       flits
Any snoop       core     n or     --       --       --                 ``addr`` is the line address
                         64+b
=============== ======== ======== ======== ======== ================== ==============================

The granted state in CompData is UC or SC for ReadShared, UC for ReadUnique and CleanUnique, and I
for ReadOnce and the atomics. An atomic CompData carries the old value in the bytes addressed by the
request, with ``be`` set on exactly those bytes (``2^size`` bytes, also for AtomicCompare), and
``be`` all zero in the other flit. Only bytes with ``be`` set carry defined data.

The table below gives the field values of every message that the slice accepts. A requester sets
``tgt_id`` to the slice node ID and ``src_id`` to its own node ID. In it, t is the TxnID of the
request, n the DBID received from the slice, and s the TxnID of the snoop being answered.

=================== ======= ===== ======== ========================= ========== =====================
Message             txn_id  dbid  resp     pass_dirty                err        be
=================== ======= ===== ======== ========================= ========== =====================
CompAck             t       n     I        0                         OK         --
SnpResp             s       0     final    0                         OK         --
                                  state
SnpRespFwded        s       0     final    0                         OK         --
                                  state
SnpRespData         s       0     final    1 if the data is dirty    OK         all ones
                                  state
SnpRespDataFwded    s       0     final    1 (the data is dirty)     OK         all ones
                                  state
CopyBackWrData      t       n     state    0                         OK         all ones
                                  at send
NonCopyBackWrData   t       n     I        0                         OK         see below
=================== ======= ===== ======== ========================= ========== =====================

The slice finds the tracker or CompAck entry of a CompAck, and the tracker of CopyBackWrData or
NonCopyBackWrData, by its ``dbid``, and
the tracker or back-invalidation slot of a snoop response by its ``txn_id``. Write data is placed
in the buffer line reserved for its ``dbid``, and snoop data in the line reserved for its
``txn_id``. The slice does not use the ``txn_id`` of CompAck and write data, nor the ``err`` field
of any flit it receives (write and snoop data included), and requesters send the values in the
table.

The ``resp`` of a snoop response is the state of the core after the snoop. The ``resp`` of
CopyBackWrData is the state of the written-back line when the data is sent, after any snoop that
crossed the writeback (section 7.2). UD or SD means the data is dirty and the slice writes it to
memory. UC or SC means the data is clean, and I means the data is not valid. The slice writes
neither to memory.

NonCopyBackWrData of WriteUniqueFull has ``be`` all ones in both flits. For WriteUniquePtl, ``be``
marks the bytes to write and may be zero in either flit or in both (a write of no byte, handled as
any WriteUniquePtl). For AtomicStore, AtomicLoad and
AtomicSwap, the operand sits in the addressed bytes of the flit whose ``data_id`` is PA[5], with
``be`` set on exactly those bytes. For AtomicCompare, the compare value sits in the addressed bytes
and the swap value at byte offset (PA[5:0] XOR ``2^size``) of the same beat, so ``be`` marks
``2^(size+1)`` bytes. The other flit of an atomic operand has ``be`` all zero.

A forwarded CompData is sent by the owner straight to the requester, with ``tgt_id`` = ``fwd_nid``,
``txn_id`` = ``fwd_txn_id``, ``dbid`` = the snoop ``txn_id``, the forwarded state in ``resp``,
``pass_dirty`` 1 when that state is UD, and ``be`` all ones. The requester cannot tell it from a
CompData of the slice except by ``src_id``, and answers it with the same CompAck.

=====================================================================================================
4 Address mapping
=====================================================================================================

Physical addresses are 48 bits and lines are 64 bytes, so the line address is PA[47:6]. The slice
that owns a line is given by a hash of the line address:

* fold(PA) is the XOR of the 5-bit groups PA[15:11], PA[20:16], PA[25:21], PA[30:26], PA[35:31],
  PA[40:36], PA[45:41] and PA[47:46] zero-extended to five bits.
* The slice index is PA[10:6] XOR fold(PA).

A slice owns the lines whose slice index equals ``strap_slice_idx``. Because PA[10:6] can be
rebuilt from the slice index and PA[47:11] (PA[10:6] = ``strap_slice_idx`` XOR fold(PA)), the
directory stores only PA[47:11]. Every snoop and AXI address that the slice sends is rebuilt this
way, so it equals the address of the request. Each slice owns 2^37 lines.

The worked example below is the address 0x0_4a21_07c0.

================================= ============ =========================================
Quantity                          Value        Note
================================= ============ =========================================
Line address PA[47:6]             0x128_841f   Carried in the SNP ``addr`` field
PA[47:11]                         0x9_4420     Stored line key
Groups PA[15:11] to PA[30:26]     0, 1, 17, 18 PA[47:31] is zero
fold(PA)                          2            0 XOR 1 XOR 17 XOR 18
PA[10:6]                          31
Slice index                       29           31 XOR 2
Set, product configuration        1056 (0x420) PA[21:11]
Tag, product configuration        0x128        PA[47:22], 26 bits
Set, layout configuration         32 (0x20)    PA[18:11]
Tag, layout configuration         0x944        PA[47:19], 29 bits
================================= ============ =========================================

The set index is the low bits of PA[47:11] and the tag is the rest. The table below gives them for
each configuration.

==================== ====== ========== ================ ================
Configuration        Sets   Set index  Tag              Entry data bits
==================== ====== ========== ================ ================
Product              2048   PA[21:11]  PA[47:22], 26    47
Layout               256    PA[18:11]  PA[47:19], 29    50
Formal proof         4      PA[12:11]  PA[47:13], 35    56
==================== ====== ========== ================ ================

=====================================================================================================
5 Requesters
=====================================================================================================

5.1 Node IDs and classes
------------------------

A requester is named by its node ID, which is also its requester index. Nodes 0 to 63 are caching
cores and nodes 64 to 71 are I/O requesters, which never cache a line. Any other source ID is not a
requester. The testbench places the home slices at node 96 plus the slice index. Cores send the
core opcodes and I/O requesters the I/O opcodes of section 3.1, and both may send atomics.

A core holds a line in one of the states I, SC, UC and UD. The directory tracks cores only.

5.2 Rules for requesters
------------------------

The slice relies on the rules below. The testbench requester checker checks each of them. What the
slice does when a rule is broken is not specified, except where section 9 says otherwise.

1. A requester accepts SNP, RSP and DAT flits without depending on the progress of its own
   requests. It may hold ready low only for a bounded time.
2. A core answers every snoop with exactly one response, as section 7 says. This holds while its
   own request for the line is outstanding, and it answers from a pending writeback too.
3. A core sends CompAck after it has received both flits of CompData, or the Comp, of a
   ReadShared, ReadUnique, CleanUnique or MakeUnique. No other request gets a CompAck. A request
   refused with a field-check error gets no CompAck and sends no data.
4. A requester sends CopyBackWrData only after CompDBIDResp, and NonCopyBackWrData only after
   DBIDResp, with the DBID it received. Each write data message is sent once, as two flits.
5. A core sends no other request for a line from the moment it sends an Evict or WriteBackFull of
   that line until that request has completed (Comp of the Evict received, or CopyBackWrData of the
   WriteBackFull sent), including while the Evict or WriteBackFull is being retried.
6. A core has at most one request outstanding for a line. I/O requesters may have several.
7. A core sends ReadShared and ReadUnique from I, CleanUnique from SC, MakeUnique from I or SC,
   Evict from UC or SC, and WriteBackFull from UD. It may also drop an SC or UC line without an
   Evict, and the slice then treats it as a holder until a snoop or a later request says otherwise.
   A core that has dropped its copy in this way holds I, so it sends ReadUnique or MakeUnique for
   the line, never CleanUnique (section 8.3).
8. A requester keeps its TxnIDs unique among its transactions that have not completed. A
   transaction completes when its last message has been sent or received: CompAck sent, data sent,
   or the final Comp or CompData received where no CompAck is due.
9. A requester has at most 15 requests to a slice that were refused with RetryAck and are not yet
   resent, so that its owed and granted credits at that slice never exceed 15 together.
10. A requester sets ``credited`` only on a resent request, and only when it holds a granted
    credit from that slice that it has not used.
11. A core that software marks offline (section 11) has stopped sending requests and holds no line.

5.3 Retry and credits
---------------------

A request that passes its field checks and finds a free tracker is accepted. The number of trackers
is 64 (16 in the layout configuration). A tracker is free from the cycle after its transaction
completes (section 6.9), and the intake counts it one cycle later (section 8.5).

An uncredited request is accepted only while the number of free trackers is larger than the number
of reserved trackers and no online requester is owed a credit. Otherwise it gets a RetryAck with
its TxnID, takes no tracker, and one credit is owed to its requester. The requester keeps the
request and resends it, with ``credited`` set, once it has received a CreditGrant.

When a tracker becomes free while any requester is owed a credit, the tracker is reserved, one
owed credit of the next owed requester in round-robin order becomes a granted credit, and a
CreditGrant is sent to that requester. The round-robin order runs over node IDs 0 to 71 in
increasing order, wrapping after 71, and starts after the requester granted last. After reset it
starts at node 0. A requester with several owed credits gets one per turn. A requester that holds
three granted credits that it has not used is passed over until it uses one.

A credited request from a requester with a granted credit uses one granted credit and one reserved
tracker, and is accepted. Every free tracker is reserved while any credit is owed, so an
uncredited request is retried until every owed credit has been granted, even when trackers are
idle. A credit may be used by any one of the requester's retried requests. Section 8.5 gives the
order of retries and grants with the other events.

=====================================================================================================
6 Request flows
=====================================================================================================

Every accepted request makes one directory update when it reaches the head of its line's order
(section 8.1). The update decides the snoops, the data source and the new directory entry from the
opcode, the requester and the entry found. The tables in this section give these decisions for
every request. Sections 9 and 14 give the cases that end in an error and the flows that are not
built yet. CompDBIDResp and DBIDResp are sent after the request's directory update.

6.1 Notation
------------

The directory entry of a line is INV when the line is in neither directory. Otherwise it is one of
EX(c) for an owner c, SH1, SH2 or SH3 with one to three sharer pointers, or COARSE with a mask of
groups of four cores (section 10). In the tables, r is the requester and o the owner of an EX entry
other than r.

A snoop to "all" goes to every core that the entry may cover: the pointers, or the four cores of
each marked group of a COARSE entry. "All but r" is the same set without r. A snoop is never sent
to a core that is marked offline, and such a core counts as having answered SnpResp I. The order of
the snoops of one request is free. "Memory" is one AXI read of the line.

A read that finds EX(o) with o offline therefore sends no forwarding snoop. It reads memory, the
slice sends CompData itself, and the entry after is the one that the tables give (SH2(o, r) for
ReadShared, EX(r) for the others). The read remains a forwarded read for section 6.9: its CompData
carries the tracker index as DBID, and the tracker completes at the CompAck without handing over
to a CompAck entry.

"r added" turns SH1 into SH2, SH2 into SH3 and SH3 into COARSE (the groups of the three pointers
and of r), and marks the group of r in a COARSE entry. It leaves the entry unchanged when r is
already a pointer or its group is marked. "r removed" turns EX(r) and SH1(r) into INV, takes r out
of an SH2 or SH3 entry, and leaves a COARSE entry and any entry that does not list r unchanged.

In the columns "Requester sees", the messages are given in the order in which the requester
receives or sends them. CompData is always two flits.

6.2 ReadShared
--------------

A ReadShared is handled as in the table below.

==================== ================= ================================== ======================== ============
Entry before         Snoops            Data                               Requester sees           Entry after
==================== ================= ================================== ======================== ============
INV or EX(r)         none              memory                             CompData UC, CompAck     EX(r)
SH1, SH2, SH3,       none              memory                             CompData SC, CompAck     r added
COARSE
EX(o)                SnpSharedFwd to o o forwards SC. If o answers        CompData SC (from o or   SH2(o, r)
                                       SnpResp, memory.                   the slice), CompAck
==================== ================= ================================== ======================== ============

When o answers SnpSharedFwd with SnpRespDataFwded, its data is dirty and the slice writes it to
memory. The SH2 entry holds o in pointer slot 0 and r in slot 1, and it is written whatever o
answers.

As an example, core 17 sends ReadShared for 0x0_4a21_07c0 with TxnID 0x2a to slice 29, and the entry
is EX(9). The slice takes tracker n and sends SnpSharedFwd to 9 with ``addr`` 0x128_841f, ``txn_id``
n, ``fwd_nid`` 17 and ``fwd_txn_id`` 0x2a. Core 9 sends CompData SC to 17 with ``txn_id`` 0x2a and
``dbid`` n, and SnpRespFwded SC (or SnpRespDataFwded SC with ``pass_dirty`` 1 if its line was UD) to
the slice. Core 17 sends CompAck with ``dbid`` n. The entry becomes SH2(9, 17).

6.3 ReadUnique
--------------

A ReadUnique is handled as in the table below.

==================== ================= ================================== ======================== ============
Entry before         Snoops            Data                               Requester sees           Entry after
==================== ================= ================================== ======================== ============
INV or EX(r)         none              memory                             CompData UC, CompAck     EX(r)
SH1, SH2, SH3,       SnpInvalidate to  memory, read in parallel with the  CompData UC, CompAck     EX(r)
COARSE               all but r         snoops and sent after the last
                                       snoop response
EX(o)                SnpUniqueFwd to o o forwards UC, or UD with          CompData UC or UD (from  EX(r)
                                       ``pass_dirty`` 1. If o answers     o or the slice), CompAck
                                       SnpResp, memory.
==================== ================= ================================== ======================== ============

As a second example, core 17 sends ReadUnique for 0x0_4a21_07c0 and the entry is SH2(3, 9). The
slice sends SnpInvalidate to 3 and 9 and reads the line. After both SnpResp I are in, it sends
CompData UC to 17, and the entry becomes EX(17).

6.4 CleanUnique and MakeUnique
------------------------------

A CleanUnique gives Comp without data only when the entry lists r by a pointer. A COARSE entry
never counts as listing r, because its group mask cannot tell whether r still holds the line. The
table below gives every case.

==================== ================= ================================== ======================== ============
Entry before         Snoops            Data                               Requester sees           Entry after
==================== ================= ================================== ======================== ============
EX(r)                none              none                               Comp UC, CompAck         EX(r)
SH1, SH2 or SH3      SnpInvalidate to  none. Comp is sent after the last  Comp UC, CompAck         EX(r)
listing r            all but r         snoop response.
INV, COARSE, or      as ReadUnique     as ReadUnique                      CompData UC or UD,       EX(r)
SH1 to SH3 not                                                            CompAck
listing r
EX(o)                as ReadUnique     as ReadUnique                      CompData UC or UD,       EX(r)
                                                                          CompAck
==================== ================= ================================== ======================== ============

A core whose CleanUnique receives CompData installs that data in place of its own copy. A
MakeUnique is handled as in the table below. Its requester writes the whole line afterwards, so
SnpInvalidate discards a dirty copy held by o.

==================== ================= ================================== ======================== ============
Entry before         Snoops            Data                               Requester sees           Entry after
==================== ================= ================================== ======================== ============
INV or EX(r)         none              none                               Comp UC, CompAck         EX(r)
any other            SnpInvalidate to  none. Comp is sent after the last  Comp UC, CompAck         EX(r)
                     all but r         snoop response.
==================== ================= ================================== ======================== ============

6.5 Evict and WriteBackFull
---------------------------

Evict and WriteBackFull send no snoops. They are handled as in the table below, whatever the entry
lists.

==================== ================= ================================== ======================== ============
Request              Snoops            Data                               Requester sees           Entry after
==================== ================= ================================== ======================== ============
Evict                none              none                               Comp I                   r removed
WriteBackFull        none              CopyBackWrData, written to memory  CompDBIDResp, sends      r removed
                                       when its ``resp`` is UD or SD      CopyBackWrData
==================== ================= ================================== ======================== ============

A WriteBackFull or Evict from a core that the entry does not list completes in the same way and
leaves the entry unchanged. This happens when a snoop crossed it (section 7.2).

6.6 I/O requests
----------------

ReadOnce returns a snapshot of the line and never allocates a directory entry. It gets no CompAck.
It is handled as in the table below.

==================== ================= ================================== ======================== ============
Entry before         Snoops            Data                               Requester sees           Entry after
==================== ================= ================================== ======================== ============
EX(c), any owner     SnpOnce to c      the data of SnpRespData. If c      CompData I               unchanged
                                       answers SnpResp, memory.
any other            none              memory                             CompData I               unchanged
==================== ================= ================================== ======================== ============

WriteUniqueFull and WriteUniquePtl are handled as in the table below. In every case the requester
receives DBIDResp, sends NonCopyBackWrData, and then receives Comp. The Comp is sent only after
every snoop response is in and the memory write has its BRESP, and it carries the write error
(section 9.3). The entry always becomes INV.

==================== ================= ====================================================================
Entry before         Snoops            Memory write
==================== ================= ====================================================================
WriteUniqueFull,     none              the whole line with strobes all ones
INV
WriteUniqueFull,     SnpInvalidate to  the whole line with strobes all ones. Dirty data of an owner is
any other            all               discarded.
WriteUniquePtl,      none              the bytes marked by ``be``, with those strobes
INV
WriteUniquePtl,      SnpInvalidate to  the bytes marked by ``be``, with those strobes
SH1 to SH3, COARSE   all
WriteUniquePtl,      SnpUnique to c    with dirty data from c, the whole line with the new bytes over c's
EX(c)                                  data. Otherwise the bytes marked by ``be``.
==================== ================= ====================================================================

When c returns clean data to the SnpUnique of a WriteUniquePtl, the slice may write either the
merged line or the new bytes alone, and the memory content is the same.

6.7 Atomics
-----------

An atomic executes at home after every copy of the line, the requester's included, has been
removed. The table below gives the snoops and the source of the old line. In every case the
requester receives DBIDResp, sends the operand as NonCopyBackWrData, and then receives the final
response, and the entry becomes INV.

==================== =================================== =====================================
Entry before         Snoops                              Old line
==================== =================================== =====================================
EX(c), c may be r    SnpUnique to c                      the data of SnpRespData from c, or
                                                         memory if c answers SnpResp
SH1 to SH3, COARSE   SnpInvalidate to all, r included    memory
INV                  none                                memory
==================== =================================== =====================================

The memory read is issued after the last snoop response. The slice computes the new value of the
addressed bytes (section 3.1) and writes the line to memory, with the new value in the addressed
bytes and the old line elsewhere. AtomicCompare writes the line even when the compare fails, with
its content unchanged. After the write's BRESP, AtomicStore gets Comp I and the other atomics get
CompData I carrying the old value of the addressed bytes (section 3.6).

6.8 Back-invalidation
---------------------

When a line must leave the directory to make room, because its set and the victim directory are
full or the victim directory is disabled, the slice back-invalidates it. The request that needed
the room waits, and the location that the back-invalidation frees is kept for that request. The
slice sends SnpUnique to the owner of an EX entry, or SnpInvalidate to every core of a shared or
coarse entry, with ``txn_id`` 64 plus the slot index (0 to 7). Dirty data from the owner
(SnpRespData with ``pass_dirty`` 1) is written to memory, and a write error is logged as in section
9.3. The line then has entry INV, and no requester message is sent. Up to 8 back-invalidations run
at once.

A back-invalidation completes when every snoop response is in and the memory write of any dirty
data is entered. It does not wait for the BRESP, because a later read of the line is held until
then (section 8.8). Requests for the line wait for the back-invalidation (section 8.7).

When every core that the entry covers is offline, the back-invalidation sends no snoop. It
completes without data, writes nothing to memory and leaves the line INV, and the location it frees
goes to the waiting request as above. It is counted in CNT_BINV_OVF or CNT_BINV_OTHER like any
other back-invalidation, because the count is taken when the directory decides it.

6.9 Completion points
---------------------

A tracker completes, frees its line for the next request in order and becomes free for a new
request, at the point given in the table below. A memory write is "entered" when the memory master
has accepted it into its write queue, which is no later than its AW handshake.

=============================================== ===================================================
Request                                         The tracker completes when
=============================================== ===================================================
ReadShared, ReadUnique, CleanUnique, MakeUnique CompAck is received, every snoop response is in,
                                                and the memory write of any dirty snoop data is
                                                entered, or earlier when it hands over to a
                                                CompAck entry (below)
Evict                                           Comp has entered the RSP out register (below)
WriteBackFull                                   both flits of CopyBackWrData are in, and their
                                                memory write is entered when the data is dirty
ReadOnce                                        its CompData has been handed to the data buffer
                                                for sending and every snoop response is in
WriteUniqueFull, WriteUniquePtl, AtomicStore    Comp has entered the RSP out register (below)
AtomicLoad, AtomicSwap, AtomicCompare           its CompData has been handed to the data buffer
                                                for sending (below)
=============================================== ===================================================

A tracker of ReadShared, ReadUnique, CleanUnique or MakeUnique that has nothing left but the
CompAck when it sends the response that the requester acknowledges (a Comp, or CompData from the
data buffer) hands its line over to a CompAck entry and completes when that response is sent. A
response counts as sent when a Comp enters the RSP out register, when CompData is handed to the
data buffer for sending, or, for CompData streamed from memory, when its last R beat is taken. The
response then carries the entry's DBID, 128 + e for entry e of ``NUM_ACK`` (16 in the product
configuration, 8 in the layout configuration), a range that no tracker index or snoop TxnID
uses. The entry keeps the line, its
way lock and its place in the order of section 8.1 until the CompAck arrives, so a later request to
the line waits for the CompAck exactly as it would behind the tracker. If no entry is free, the
response carries the tracker index and the tracker completes as the table gives. Forwarded reads
(section 6.2, 6.3) always carry the tracker index, because it goes out in the forwarding snoop. A
read whose owner is offline is served the same way (section 6.1).
CompData streamed from memory claims its entry at its first beat, and both flits carry the entry's
DBID. Reset empties every entry.

An Evict grants nothing and writes no memory, so its tracker completes when its Comp is placed
in the RSP out register, which can be before the Comp leaves the slice under RSP out
back-pressure. A later request to the line can then be served, and its snoops sent, while that
Comp still waits. This is allowed because the evicting core holds no copy and answers such a
snoop as section 7.2 gives, and because it never uses the DBID of the Comp.

The final response of an I/O write or an atomic is queued only after every snoop response of the
request is in and its memory write has its BRESP (sections 6.6 and 6.7), and the tracker completes
when it is queued. A later request to the line can then be served, and answered, while that
response still waits at RSP out or DAT out. This is allowed because the requester is left with no
copy and sends no CompAck, because memory already holds the result that the later request reads,
and because the CompData of an atomic stays in its buffer line, which is not given to another
request until both flits have left. A core sends no other request for the line until the response
has arrived (rules 6 and 8 of section 5.2), and the responses of one I/O requester have no defined
order (section 8.1).

A snoop response therefore never arrives for a tracker that has been reused. The CompData flits of
a ReadOnce or an atomic, the final Comp of an I/O write or AtomicStore, and the Comp of a stash
request can leave after the tracker has been reused, so their ``dbid`` may name a tracker that
already serves another request.
These requests send no CompAck, so the requester never uses that value. A back-invalidation slot
completes when every snoop response is in and the memory write of any dirty data is entered.

=====================================================================================================
7 Snoops
=====================================================================================================

7.1 Responses
-------------

A core answers each snoop according to its state, as in the table below. "Forward" is a CompData
sent straight to ``fwd_nid`` (section 3.6). Where two answers are given, either is legal. The final
state is the state of the core after the snoop, and it is carried in ``resp`` of the response.

============== ========== ====================================== ===================== ============
Snoop          Core state Response to the slice                  Forward               Final state
============== ========== ====================================== ===================== ============
SnpOnce        I          SnpResp I                              none                  I
SnpOnce        SC or UC   SnpRespData, ``pass_dirty`` 0, or      none                  unchanged
                          SnpResp
SnpOnce        UD         SnpRespData UD, ``pass_dirty`` 0       none                  UD
SnpSharedFwd   I          SnpResp I                              none                  I
SnpSharedFwd   UC         SnpRespFwded SC or I                   CompData SC           SC or I
SnpSharedFwd   UD         SnpRespDataFwded SC or I,              CompData SC           SC or I
                          ``pass_dirty`` 1
SnpUniqueFwd   I          SnpResp I                              none                  I
SnpUniqueFwd   UC         SnpRespFwded I                         CompData UC           I
SnpUniqueFwd   UD         SnpRespFwded I                         CompData UD,          I
                                                                 ``pass_dirty`` 1
SnpUnique      I          SnpResp I                              none                  I
SnpUnique      SC or UC   SnpResp I, or SnpRespData I with       none                  I
                          ``pass_dirty`` 0
SnpUnique      UD         SnpRespData I, ``pass_dirty`` 1        none                  I
SnpInvalidate  any        SnpResp I                              none                  I
============== ========== ====================================== ===================== ============

The slice sends SnpOnce, SnpSharedFwd and SnpUniqueFwd only to the owner of an EX entry, so a core
in SC does not receive them while the directory is correct. A core in SC that does receive one
answers as if it were in UC. SnpInvalidate discards dirty data. It goes to a UD line only for a
MakeUnique or WriteUniqueFull, which overwrite the whole line.

The slice acts on each response as in the table below. A snoop response always counts toward the
completion of the tracker or slot named by its ``txn_id``.

====================== ==============================================================================
Response               Action of the slice
====================== ==============================================================================
SnpResp                No data. If the flow needs the owner's data (ReadShared, ReadUnique or
                       CleanUnique after a forwarding snoop, ReadOnce, atomics), the slice reads
                       memory and sends CompData itself. The entry written by the request stands.
SnpRespFwded           The requester has its data from the snooped core. No memory access.
SnpRespData            With ``pass_dirty`` 1, the data is written to memory, merged under the new
                       bytes for WriteUniquePtl and used as the old line for an atomic. With
                       ``pass_dirty`` 0, the data is sent to a ReadOnce requester or used as the
                       old line of an atomic, and memory is not written for it.
SnpRespDataFwded       The data is written to memory.
====================== ==============================================================================

Data is legal only in answer to SnpOnce, SnpSharedFwd and SnpUnique, for which the slice reserves
buffer room before it sends the snoop. A data response to SnpInvalidate or SnpUniqueFwd is dropped
as unexpected (section 9.4), and the snoop then stays unanswered. Any other response that the
tables do not allow is a requester error.

When the owner answers SnpResp, because it dropped a clean line or its Evict crossed the snoop, the
data comes from memory. The entry written by the request stands, because the directory may track a
superset of the holders. For ReadShared the entry becomes SH2(o, r) although o holds nothing.

7.2 Pending writebacks and evictions
------------------------------------

A core that has sent WriteBackFull and not yet sent its CopyBackWrData answers snoops as if it
still held the line, in the state of the pending data. That state starts at UD. Each snoop changes
it as in the table below, and CopyBackWrData carries the final state in ``resp``.

============== =========================================================== ======================
Snoop          Response and forward                                        Pending data after
============== =========================================================== ======================
SnpOnce        SnpRespData UD, ``pass_dirty`` 0                            UD, still dirty
SnpSharedFwd   CompData SC forwarded, SnpRespDataFwded SC,                 SC, clean
               ``pass_dirty`` 1
SnpUniqueFwd   CompData UD forwarded with ``pass_dirty`` 1, SnpRespFwded I I
SnpUnique      SnpRespData I, ``pass_dirty`` 1                             I
SnpInvalidate  SnpResp I                                                   I
============== =========================================================== ======================

Only a snoop that passes the dirty data to memory or to a new owner, or that discards it for a
full-line write, changes the pending data from dirty. SnpOnce never does. A pending line that is
already SC answers later snoops as a line in SC.

A core that has sent an Evict has already dropped its line, and answers every snoop with SnpResp I.

=====================================================================================================
8 Ordering
=====================================================================================================

8.1 Requests to one line
------------------------

Accepted requests to one line are served in the order of their REQ handshakes. Each request makes
its directory update only after the request before it on that line has completed (section 6.9),
and it sees the entry that the earlier request wrote. Requests to different lines are not ordered
with each other, and their messages, snoops and memory accesses may interleave in any way.

A request refused with RetryAck or with a field-check error has no place in the order. A resent
request takes its place at the handshake of the resend, so later requests may overtake it.

Messages on different channels, and messages of different transactions on one channel, have no
defined order, except where a flow in section 6 orders them. The slice does not rely on the mesh
keeping the order of two messages between one pair of nodes, even on one channel. Every read returns the data of the
last write to its line in this order, whether that write is in memory, in the slice or in a core.

8.2 Writeback or Evict crossing a snoop
---------------------------------------

A WriteBackFull or Evict and another request to the same line can meet in two orders:

* The WriteBackFull or Evict is first. It completes, and removes r from the entry, before the other
  request makes its update. Its data is in the slice, so r gets no snoop for the line.
* The other request is first. Its snoop reaches r while the WriteBackFull or Evict is pending, and r
  answers as section 7.2 says. The WriteBackFull or Evict then completes normally. It removes r
  only if the entry still lists r, and its data is written only if it is still dirty.

In both orders memory ends with the last dirty data, and no line is left untracked.

8.3 CleanUnique after losing the copy
-------------------------------------

A core may lose its SC copy to a snoop while its CleanUnique waits. The request that removed the
copy leaves an entry that does not list the core by a pointer (EX of another core, INV, or COARSE),
so the CleanUnique is served as a ReadUnique and returns CompData. A core must therefore accept
CompData for a CleanUnique, and treat it as in section 6.4. Comp without data is returned only when
the entry lists the core by a pointer, which means that no snoop has removed its copy.

A core that dropped its copy without an Evict is still listed, so the slice cannot tell a
CleanUnique sent after the drop from a legal one. Such a CleanUnique breaks rule 7 of section 5.2.
When the entry lists the core by a pointer, the slice answers Comp UC without data as section 6.4
gives, and the entry becomes EX of the core, which holds no valid data for the line. The core must
then keep the line in I, send CompAck, and answer later snoops as a core in I. The next request
for the line then reads memory, which holds the last data, because only a clean copy may be
dropped. When the entry does not list the core by a pointer, the CleanUnique returns CompData and
no harm is done. The testbench requester checker reports every CleanUnique sent after a drop.

8.4 Owner answers that it no longer holds the line
--------------------------------------------------

When the owner of an EX entry answers a forwarding snoop, SnpOnce or SnpUnique with SnpResp, the
slice reads memory for the data, and the entry that the request wrote stands (section 7.1). An
owner that dropped a dirty line must have written it back first (rule 7 of section 5.2), so memory
then holds the last data.

8.5 Retry and credits
---------------------

The counts of free and reserved trackers, owed credits and granted credits change in the order
below. A tracker that becomes free is counted for these decisions from the second cycle after the
cycle in which its transaction completes.

* A request is accepted or refused when its REQ handshake is decoded, against the counts of that
  cycle (section 5.3).
* Each tracker that becomes free while any credit is owed is reserved at once, and one CreditGrant
  goes to the next owed requester in round-robin order over all 72 requesters.
* A credited request with a granted credit takes a reserved tracker. A credited request without
  one is refused with the credit check (section 9.1).
* A credited request with a granted credit that fails another field check returns its reservation
  and its granted credit is used up. The returned reservation is handled as a tracker that becomes
  free.
* When software marks a core offline, the credits owed to it are cancelled, and each credit granted
  to it and not yet used returns its reservation, handled as a tracker that becomes free.

RetryAck, CreditGrant and the other RSP out messages have no defined order among themselves. A
requester may receive a CreditGrant before the RetryAck that it answers, and it must keep the
credit.

8.6 Atomics
-----------

An atomic is served in its line's order like any other request. It sees the result of every
earlier write to the line, including dirty data held by a core, and every later request sees its
result. Atomics to one line from any requesters take effect one after another, and atomics to
different lines are not ordered.

8.7 Back-invalidation against a new request
-------------------------------------------

A back-invalidation is started only for a line that no request holds after its directory update.
It holds the line from its start until its location has been freed in the directory, a few cycles
after it completes. A request to that line accepted in that time waits for it, then makes its
update and finds INV.

When a request already holds a line, later requests to it wait in that request's order, and never
behind the back-invalidation. A back-invalidation can have requests waiting behind it only when no
request held the line when those requests arrived. A request that is waiting for its update when
the back-invalidation starts makes its update after the back-invalidation has completed.

A core may receive a back-invalidation snoop while one of its own requests for the line is on its
way. It answers according to its state, and its request is served after the back-invalidation.

8.8 Memory accesses to one line
-------------------------------

The slice keeps the memory accesses of one line in the line's order:

* While a write to a line has no BRESP, a later write to the same line uses the same AWID, so
  memory receives them in order.
* At most 4 writes per AWID are outstanding. A fifth write to a line waits until one of the writes
  with its AWID has its BRESP.
* No AR of a line is issued while a write to that line has no BRESP.

Accesses to different lines have no defined order. R and B responses of different IDs may come
back in any order.

8.9 Purge against a promotion
-----------------------------

A purge operation on set S and any operation that moves an entry of S between the set and the
victim directory are ordered in the directory pipeline. The purge therefore removes the purged core
from every pointer entry of S and from every valid, non-draining victim entry of S, whichever way
the entry moved. COARSE entries keep their group bits. A purge has no effect at the ports except
through the snoops that later requests no longer send to the purged core. Section 11.2 gives the
purge operation in full.

=====================================================================================================
9 Errors
=====================================================================================================

9.1 Field checks
----------------

Every request is checked in the cycle after its REQ handshake. The checks are listed in the table
below with the code that the registers log for them. When several checks fail, only the first in
the priority column is reported.

==== ========= ======== =============================================================================
Code Kind      Priority Condition
==== ========= ======== =============================================================================
0    opcode    1        The opcode is not in section 3.1.
2    source    2        ``src_id`` is 72 or above.
1    class     3        A core opcode from an I/O requester, or an I/O opcode or write stash
                        (section 14.1) from a core.
6    offline   4        The source is a core that is marked offline.
3    address   5        The slice index of ``addr`` (section 4) is not ``strap_slice_idx``.
4    atomic    6        An atomic with an illegal size or an address not aligned to its size
                        (section 3.2).
5    credit    7        ``credited`` is set and the requester has no granted credit.
==== ========= ======== =============================================================================

A request that fails a check gets a Comp with NDERR (section 3.6) and nothing else. The Comp goes
to the ``src_id`` of the request, also when that node is not a requester. It takes no
tracker, causes no snoop or memory access, exchanges no data and is not counted in CNT_REQ. The
REQERR_SEEN bit of the kind is set, the first failure since REQERR_SEEN was all clear is logged in
REQERR_INFO and REQERR_ADDR, and IRQ_STATUS.REQ_ERR is set. A credited request that fails a check
after using its credit returns its reservation (section 8.5).

9.2 Memory read errors
----------------------

RRESP is mapped per beat: OKAY and EXOKAY to OK, SLVERR to DERR and DECERR to NDERR. The error of a
memory read reaches the requester as in the list below.

* A read for a requester (ReadShared, ReadUnique, CleanUnique served as ReadUnique, ReadOnce) still
  returns CompData. Data streamed from the R channel carries in each flit the error of its own
  beat. Data that waited in the data buffer (for example for snoop responses) carries the more
  severe error of the two beats (NDERR over DERR over OK) in both flits. The granted state, the
  entry and the CompAck are as without error, and the data of a flit with an error is not valid.
* An atomic whose memory read has an error in either beat is aborted. Memory is not written, the
  entry still becomes INV, and the final response carries the more severe error of the two beats
  (Comp for AtomicStore, CompData with the error in both flits for the others).

9.3 Memory write errors
-----------------------

BRESP is mapped as RRESP. A write error of a WriteUniqueFull or WriteUniquePtl is returned in the
``err`` of its Comp. A write error of an atomic is returned in its final response, in both flits of
CompData. A write error with no requester waiting (WriteBackFull data, dirty snoop data, and
back-invalidation data) is logged in WERR_ADDR_LO and WERR_ADDR_HI if IRQ_STATUS.MEM_WERR was clear,
and sets IRQ_STATUS.MEM_WERR. No message is sent for it.

9.4 Unexpected flits
--------------------

A flit on RSP in or DAT in is unexpected in the cases below:

* Its opcode is not one that the slice accepts on that channel (section 3.1). On DAT in these are
  SnpRespData, SnpRespDataFwded, CopyBackWrData and NonCopyBackWrData.
* A CompAck whose ``dbid`` names a tracker that is not waiting for a CompAck, or names neither a
  tracker nor a CompAck entry.
* A CompAck whose ``dbid`` names a CompAck entry that is not holding a line for the requester in
  ``src_id``: a free entry, an entry whose response has not been sent in full, an entry that has
  already received its CompAck, or a CompAck from another node.
* SnpResp or SnpRespFwded whose ``txn_id`` names a tracker or slot with no snoop outstanding.
* CopyBackWrData or NonCopyBackWrData whose ``dbid`` matches no buffer line reserved for write
  data, or SnpRespData or SnpRespDataFwded whose ``txn_id`` matches no line reserved for snoop
  data.
* A DAT flit whose ``data_id`` was already received for the same message.
* A DAT flit for a buffer line whose send on DAT out or memory write is still pending.

An unexpected flit is dropped and changes no transaction. Each one adds 1 to UNEXP_COUNT and sets
IRQ_STATUS.UNEXP, and the first one since IRQ_STATUS.UNEXP was clear is logged in UNEXP_INFO. The
slice does not check the source of a response, so a response from a core that was not snooped,
while the named tracker has other snoops outstanding, is counted as one of them. That is a
requester error that the slice cannot detect.

A snoop response on RSP in is found unexpected in the cycle of its handshake. Any other RSP in flit,
and a DAT in flit that matches no buffer line reserved for its kind, is found one cycle after its
handshake, because the trackers register the check. Snoop data that fills its buffer line but
answers no outstanding snoop is found unexpected when the buffer reports the whole message, two or
more cycles after the handshake of its second flit. Up to four unexpected flits can therefore be
found in one cycle: one snoop response, one other RSP in flit, one snoop data message and one other
DAT in flit. Each of them adds 1 to UNEXP_COUNT. If UNEXP_INFO is free, it logs the RSP in flit
other than a snoop response, or else the snoop response, or else the snoop data, or else the other
DAT in flit. For snoop data it holds the ``src_id`` of the flit that completed the message, the
``txn_id`` and the opcode.

Snoop data is written into its buffer line before it is found unexpected. Stray snoop data that
reaches a line reserved for snoop data of the same tracker or slot therefore replaces the data in
that line, although it completes no snoop and changes no transaction state. That is also a
requester error that the slice cannot detect.

9.5 Directory errors
--------------------

A single-bit error in a directory entry is corrected when the row is read, and the corrected row is
written back with the operation. An uncorrectable entry (a double-bit error, or a reserved format)
is logged in ECC_LOG with its set and way, sets IRQ_STATUS.ECC_UNCORR and is written as INV. Its
way is then retired: it is entered in the lowest free entry of the 8-entry retire table, which
RETIRE0 to RETIRE7 show, unless the table already holds that set and way. A retired way is never
hit, filled, refilled or chosen for replacement. Writing 1 to bit i of RETIRE_FREE frees entry i,
and the way returns to service as an INV way. An operation whose set was read before the write may
still treat the way as retired.

If the retire table is full when an uncorrectable way is reported, IRQ_STATUS.RETIRE_OVF is set,
the way is not entered and stays in service as an INV way, and it can be filled by the next
request that allocates in its set. ECC_LOG and IRQ_STATUS.ECC_UNCORR are set as for any
uncorrectable entry.

The tracking held by the lost entry is gone. A transaction that held the line when the row was read
keeps its place at the head of the line's chain, and before it completes it writes the state that
its lookup wrote back into the directory (re-install), placed as a miss that allocates would be
placed (section 10.4). Requests for the line wait behind it as usual. The loss is reported a few
cycles after the row is read, so a transaction whose work on the line is finished holds the line
for 6 more cycles, and for as long as further lost entries are reported, before the next request
for the line starts. A transaction still in that time when its entry is reported lost re-installs
it. The cores that held a line that no transaction held when its row was read are no longer
tracked, which software handles as a machine-check event.

A request whose way was freed for it by a back-invalidation in place (section 6.8) has written
nothing there until its lookup is repeated. A loss reported on that way before then needs no
re-install. The request goes on, and its line is placed as a miss that allocates would be placed,
never in the retired way.

=====================================================================================================
10 Directory
=====================================================================================================

The directory is not visible at the ports except through the snoops it causes and the
back-invalidations it starts. Its layout is given here for the directory tests, the formal proof and
the scrub.

10.1 Entry
----------

A directory entry is 54 bits in the product configuration, with the fields below.

=========== ======= ==========================================================================
Field       Bits    Meaning
=========== ======= ==========================================================================
check       53:47   SECDED check bits over bits 46:0 (section 10.3)
tag         46:21   PA[47:22]
fmt         20:18   Format
sharers     17:0    Sharer field
=========== ======= ==========================================================================

The formats are encoded as in the table below. Codes 6 and 7 are reserved and are treated as
uncorrectable.

====== ======== ==========================================================================
Code   Format   Meaning
====== ======== ==========================================================================
0      INV      The way is free
1      EX       One core may hold the line in UC or UD
2      SH1      One core may hold the line in SC
3      SH2      Two cores may hold the line in SC
4      SH3      Three cores may hold the line in SC
5      COARSE   Any core of each marked group may hold the line in SC
====== ======== ==========================================================================

Core IDs in pointers are 6 bits, because I/O requesters never cache. The sharer field of each
format is laid out as in the table below. Bits that a format does not use are zero.

======== ====================================================================================
Format   Sharer field
======== ====================================================================================
INV      zero
EX       [5:0] owner
SH1      [5:0] pointer slot 0
SH2      [5:0] slot 0, [11:6] slot 1
SH3      [5:0] slot 0, [11:6] slot 1, [17:12] slot 2
COARSE   [15:0] group mask, where bit g stands for cores 4g to 4g+3
======== ====================================================================================

A sharer that is added goes into the lowest empty slot. When a pointer is removed, the pointers in
higher slots move down by one and keep their order. SnpSharedFwd leaves the old owner in slot 0 and
the requester in slot 1. A fourth sharer turns SH3 into COARSE, with the groups of all four cores
marked. A COARSE entry never returns to a pointer format except by becoming INV or EX.

10.2 Row and macros
-------------------

One set is one row of 16 coded entries and a 15-bit tree PLRU, 879 bits in all. Way w occupies row
bits 54w+53 to 54w, and the PLRU bits 878 to 864. The PLRU bits carry no check bits, because a
flipped PLRU bit only changes a replacement choice.

The rows are split into banks. Set S is in bank S mod B, at row S div B of that bank, where B is the
bank count of the configuration, so consecutive sets fall in different banks. Each bank is one
single-port array of 879-bit rows. In the product configuration a bank holds 256 rows in three
macros of 256 x 256 bits and four of 256 x 34 bits (904 bits, 56 macros in the slice). Macro k of
the first three holds row bits 256k+255 to 256k, and macro k of the last four holds row bits
768+34k+33 to 768+34k. Bits 33:9 of the last macro (25 bits) are unused and written as zero. The
table below gives the row bits of each way and the macros that hold them, with the 256 x 34 macros
numbered 3 to 6.

====== ========== ======== ====== ========== ========
Way    Row bits   Macros   Way    Row bits   Macros
====== ========== ======== ====== ========== ========
0      53:0       0        8      485:432    1
1      107:54     0        9      539:486    1 to 2
2      161:108    0        10     593:540    2
3      215:162    0        11     647:594    2
4      269:216    0 to 1   12     701:648    2
5      323:270    1        13     755:702    2
6      377:324    1        14     809:756    2 to 4
7      431:378    1        15     863:810    4 to 5
PLRU   878:864    5 to 6
====== ========== ======== ====== ========== ========

In the layout configuration the tag is 29 bits (PA[47:19]), so an entry has 50 data bits and 57
bits in all, with the check bits at 56:50, tag at 49:21 and the other fields as above. The row is
927 bits: way w at 57w+56 to 57w and the PLRU at 926 to 912. A bank holds 128 rows in 15 macros of
128 x 64 bits, macro k holding row bits 64k+63 to 64k, and bits 63:31 of macro 14 (33 bits) are
unused. In the proof configuration a bank is two rows of flip-flops.

Every operation reads and writes the whole row, because the macros have no write mask. After reset
the scrub writes every row of every bank, all banks in the same cycles, so it takes as many cycles
as a bank has rows (256 in the product configuration, 128 in the layout configuration).

10.3 Check code
---------------

The check bits form an extended Hamming code over the 47 data bits (entry bits 46:0). Data bit i
takes codeword position p(i), the i-th integer from 3 upward that is not a power of two, so p(0)
is 3 and p(46) is 53. Check bit j (0 to 5) is the XOR of the data bits whose position has bit j
set. Check bit 6 is the XOR of all 47 data bits and check bits 0 to 5, so that the 54-bit entry has
even parity. An all-zero entry has all-zero check bits. The table below lists the data bits that
each check bit covers.

========= ======= =============================================================================
Check bit Count   Data bits
========= ======= =============================================================================
0         26      0, 1, 3, 4, 6, 8, 10, 11, 13, 15, 17, 19, 21, 23, 25, 26, 28, 30, 32, 34, 36,
                  38, 40, 42, 44, 46
1         25      0, 2, 3, 5, 6, 9, 10, 12, 13, 16, 17, 20, 21, 24, 25, 27, 28, 31, 32, 35, 36,
                  39, 40, 43, 44
2         25      1 to 3, 7 to 10, 14 to 17, 22 to 25, 29 to 32, 37 to 40, 45, 46
3         23      4 to 10, 18 to 25, 33 to 40
4         21      11 to 25, 41 to 46
5         21      26 to 46
6         47      all data bits, and check bits 0 to 5
========= ======= =============================================================================

On a read the syndrome is the XOR of the stored check bits 5:0 with those recomputed from the
data, and the parity is the XOR of all 54 stored bits. The entry is decoded as in the table below.

=========== ======================================== ============================================
Parity      Syndrome                                 Result
=========== ======================================== ============================================
0           zero                                     No error
1           zero, a power of two, or p(i)            Single error, corrected (data bit i when the
                                                     syndrome is p(i), otherwise a check bit)
0           not zero                                 Double error, uncorrectable
1           any other value (54 to 63)               Three or more errors, uncorrectable
=========== ======================================== ============================================

In the layout configuration the same construction covers 50 data bits, with p(49) = 56.

10.4 Replacement
----------------

The PLRU of a set is a tree over its 16 ways in heap order. Bit 0 is the root, and node k has the
children 2k+1 (lower half of its ways) and 2k+2 (upper half). A node bit of 1 points the victim walk
at the upper half. The walk starts at the root and follows the node bits, but turns to the other
child when the one pointed at has no eligible way below it. Every operation that leaves a line in a
way of the set touches that way, which sets every node on the way's path to point away from it. A
write that leaves a way INV does not touch it.

A way is eligible for replacement when it is neither locked, retired nor pinned. A way is locked
while a tracker or CompAck entry that has made its update holds its line there, or while the way is
kept free for a parked request. A way is pinned while a back-invalidation in place runs on it. A
free way is an INV way that is neither locked nor retired, and the lowest-numbered one is taken
first.

A request whose new state is valid is placed as in the table below. A victim entry is free when
its state is free and no other request holds it locked. CTRL.VIC_EN is read once for each request,
when its placement is decided, so the bit may change at any time.

=============================================== ===================================================
Case                                            Placement
=============================================== ===================================================
Line in a way                                   That way is updated.
Line in a valid victim entry, a free way        The entry moves to the lowest free way and the
                                                victim entry becomes free (promotion).
Line in a valid victim entry, no free way, an   The entry moves to the PLRU eligible way, whose
eligible way, VIC_EN 1                          entry moves into the promoted entry's victim slot
                                                in the same row write (swap).
Line in a valid victim entry, no free way, an   The PLRU eligible way is back-invalidated in place
eligible way, VIC_EN 0                          (CNT_BINV_OTHER), and the request waits.
Line in a valid victim entry, no eligible way   The victim entry is updated in place.
Miss, a free way                                The lowest free way.
Miss, no free way, an eligible way, VIC_EN 1,   The entry of the PLRU eligible way moves to the
a free victim entry                             lowest free victim entry (demotion), and the new
                                                entry takes the way.
Miss, no eligible way, VIC_EN 1, a free victim  The lowest free victim entry.
entry
Miss, VIC_EN 1, no free way and no free victim  The PLRU victim entry is back-invalidated
entry                                           (CNT_BINV_OVF), and the request waits.
Miss, no free way, an eligible way, VIC_EN 0    The PLRU eligible way is back-invalidated in place
                                                (CNT_BINV_OTHER), and the request waits.
Miss, no free way and no eligible way, VIC_EN 0 The request waits.
=============================================== ===================================================

A request whose new state is INV leaves a way INV if its line was in a way, and frees the victim
entry if its line was in one. When a way of set S is left INV and a victim entry of set S is valid
and not locked, the lowest-numbered such entry moves into that way in the same row write (refill).
A way that a completed back-invalidation leaves INV for a waiting request is not refilled.

The victim entry chosen for back-invalidation is the one picked by the victim walk of the 63-bit
victim PLRU over the valid entries that are not locked. An entry that holds the line of another
directory operation in D0 or D1 when the choice is made counts as locked for this walk. The chosen
entry becomes draining. Every operation that writes a
valid line into a victim entry touches that entry in the victim PLRU. A back-invalidation takes
the lowest-numbered idle slot.

A back-invalidation started for a request keeps the location that it frees (the victim entry, or
the way in place) for that request, which then repeats its lookup. A request that waits without a
back-invalidation of its own repeats its lookup after a lock is dropped or a back-invalidation
completes. A request that finds its line in a draining victim entry or in a pinned way waits until
that back-invalidation completes, and then repeats its lookup.

While CTRL.VIC_EN is 0, no line is put into the victim directory, by demotion, swap or otherwise.
Entries already there are still found by lookups and leave by promotion, refill, invalidation or
back-invalidation.

The free way, the free victim entry, the refill entry and the back-invalidation target of a
request are chosen one cycle before its decision (section 10.6). The decision of the request just
ahead, in that cycle, is not yet seen by these choices. Where that decision took the chosen free or
refill entry, the next-lowest one chosen in the same cycle is used. Where it changed the victim
entry that holds the line, or the chosen back-invalidation target, or the target is no longer
valid, the request is answered DIR_RES_REPLAY and repeats its lookup. The slot is chosen in the
decision cycle, so a slot started by the request just ahead is busy, and a slot whose CLEARED
response came in the cycle before is idle.

10.5 Victim entry
-----------------

The victim directory holds 64 entries in flip-flops (16 in the layout configuration), with a 63-bit
tree PLRU in the convention of section 10.4. An entry is 60 bits with the fields below and carries
no check bits.

=========== ======= ==========================================================================
Field       Bits    Meaning
=========== ======= ==========================================================================
vstate      59:58   0 free, 1 valid, 2 draining (under back-invalidation)
line        57:21   PA[47:11]
fmt         20:18   Format, as in the main directory
sharers     17:0    Sharer field, as in the main directory
=========== ======= ==========================================================================

Entries are numbered from 0. A draining entry stays visible to lookups until its back-invalidation
completes, and a request that hits it waits for that completion (section 8.7). A line is never held
in a way of its set and in a victim entry at the same time, and no two victim entries that are not
free hold the same line. After reset every victim entry is free and the victim PLRU is zero.

10.6 Banks and pipeline
-----------------------

An operation accepted at the directory port in cycle t reads its row in t+1 (D0), has it in t+2
(D1), checks and matches it in t+3 (D2), decides in t+4 (D3) and writes it in t+5 (D4). Each bank
takes one read or one write in a cycle. Operations to different banks are accepted in consecutive
cycles, so the directory takes up to one operation per cycle. The rules below keep the banks and
the sets apart.

1. The write of an operation goes in the cycle after its decision. An operation is not accepted in
   a cycle in which an operation of the same bank is in D3, whether or not that one writes.
2. An operation is not accepted while an earlier operation on the same set is in D0 to D3.
3. A row with a check failure is corrected in D2 and takes a second D2 cycle, and its decision
   comes one cycle later. The operation in D1 in the first of those cycles is cancelled, because its
   row has nowhere to go. The directory sends it again from D0 two cycles later, ahead of any new
   operation, and no operation is accepted in the cycle between. The cancelled operation is answered
   once, three cycles later than it would have been. From the second D2 cycle of a corrected row
   until it has decided, and while uncorrectable entries wait to be reported, no new operation is
   accepted.
4. Decisions are made in D3 in the order in which operations reach D3, one a cycle. Every change to
   the victim directory and the back-invalidation slots takes effect at the end of the D3 cycle.
5. A request answered DIR_RES_REPLAY (section 10.4) wrote nothing except a corrected row. Its
   tracker or CompAck entry sends it again ahead of new lookups.

A purge operation waiting at its port is accepted after at most three tracker operations, at one
operation per cycle as at any other rate, unless its set or bank is held by rule 1 or 2.

=====================================================================================================
11 Registers
=====================================================================================================

The registers are 32 bits wide at byte offsets on the 12-bit APB address. PADDR[1:0] and PPROT are
ignored. Every access completes without wait states (PREADY is high in every access phase from the
second cycle after reset, so a transfer whose setup phase is in the first cycle after reset takes no
wait state) and PSLVERR is always low. An access phase before the second cycle after reset waits
for PREADY. A master must not start a transfer while ``rst_n`` is low.
Unmapped offsets read 0 and ignore writes, bits outside the listed fields of a register read 0 and
ignore writes, and a write to a read-only register is ignored. A write to a RW, W1C or WO register
acts only on the bytes whose PSTRB bit is set. Counters are 32 bits and wrap. Any write clears a
counter, UNEXP_COUNT or TRK_HWM, whatever its strobes, and an event in the cycle of that write is
not counted. The register map is given in the table below.

====== =============== ========== ============ ==================================================
Offset Name            Access     Reset        Fields
====== =============== ========== ============ ==================================================
0x000  ID              RO         0x4D484E11   [31:8] NAME, 0x4D484E (MHN in ASCII).
                                               [7:4] MAJOR and [3:0] MINOR, the release
                                               (1.1)
0x004  STRAPS          RO         strap pins   [4:0] slice index, [14:8] node ID
0x008  CTRL            RW         0x00000001   [0] VIC_EN, victim directory enable.
                                               [1] PURGE_START, reads 0.
                                               [2] STASH_EN (section 14.8).
0x00C  STATUS          RO         0            [0] SCRUB_DONE, [1] PURGE_BUSY,
                                               [2] PURGE_DONE
0x010  IRQ_STATUS      W1C        0            [0] REQ_ERR, [1] UNEXP, [2] MEM_WERR,
                                               [3] ECC_UNCORR, [4] RETIRE_OVF,
                                               [5] PURGE_REFUSED
0x014  IRQ_ENABLE      RW         0            Same bits as IRQ_STATUS
0x018  OFFLINE_LO      RW         0            Bit c marks core c (0 to 31) offline
0x01C  OFFLINE_HI      RW         0            Bit c marks core 32+c offline
0x020  PURGE_TARGET    RW         0            [5:0] core to purge
0x030  REQERR_SEEN     W1C        0            [6:0] one bit per field-check kind, bit k for
                                               code k of section 9.1
0x034  REQERR_INFO     RO         0            [31] valid, [20:16] opcode, [14:8] source,
                                               [2:0] kind
0x038  REQERR_ADDR_LO  RO         0            Address [31:0] of the logged request
0x03C  REQERR_ADDR_HI  RO         0            [15:0] address [47:32] of the logged request
0x040  UNEXP_INFO      RO         0            [31] valid, [30] DAT (1) or RSP (0),
                                               [27:24] opcode, [23:16] TxnID, [14:8] source
0x044  UNEXP_COUNT     RO, write  0            Unexpected flits dropped
                       clears
0x048  WERR_ADDR_LO    RO         0            Line address [31:0] of the logged write error
0x04C  WERR_ADDR_HI    RO         0            [31] valid, [17:16] BRESP, [15:0] address [47:32]
0x050  ECC_LOG         RO         0            [31] valid, [26:16] set, [3:0] way
0x054  RETIRE_FREE     WO         0            [7:0] write 1 to bit i to free retire entry i.
                                               Reads 0.
0x060  CNT_REQ         counter    0            Requests accepted into a tracker
0x064  CNT_RETRY       counter    0            RetryAcks sent
0x068  CNT_BINV_OVF    counter    0            Back-invalidations of a victim entry because
                                               the victim directory was full
0x06C  CNT_BINV_OTHER  counter    0            Back-invalidations of a way in place, while
                                               VIC_EN is 0
0x070  CNT_VIC_HIT     counter    0            Lookups that find the line in a valid victim
                                               entry and update, move or free it (a lookup
                                               that only starts a back-invalidation in place,
                                               replays or waits is not counted)
0x074  TRK_HWM         RO, write  0            [6:0] highest number of busy trackers seen
                       clears                  since reset or the last write
0x080  RETIRE0 to      RO         0            Retire table entry i at offset 0x080 + 4i:
0x09C  RETIRE7                                 [31] valid, [26:16] set, [3:0] way
0x0A0  CNT_STASH_*     counter    0            Three stash counters at 0x0A0 to 0x0A8
                                               (section 14.8)
====== =============== ========== ============ ==================================================

After a write, TRK_HWM restarts from the current number of busy trackers. In the layout
configuration the set fields of ECC_LOG and RETIRE0 to RETIRE7 use bits 23:16, and bits 26:24 read
0.

The C header ``sw/mhn_regs.h`` and the register package of the RTL are generated from one table by
``scripts/gen_regs.py`` and hold these offsets, reset values, access kinds and fields. The
register unit test (``make test TESTS=csr_unit``) reads the header and checks it against this
table and against the reset value of every register.

The error interrupt ``irq_err`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.
Events set IRQ_STATUS bits whether or not they are enabled, and writing 1 to a bit clears it.

A log register captures an event only while its valid bit is clear. Clearing the matching
IRQ_STATUS bit clears the valid bit of UNEXP_INFO, WERR_ADDR_HI and ECC_LOG. The valid bit of
REQERR_INFO falls when every REQERR_SEEN bit has been cleared, and REQERR_ADDR_LO and REQERR_ADDR_HI
belong to it. A cleared valid bit leaves the other fields of a log holding the last event until
the next capture. REQERR_ADDR_LO and REQERR_ADDR_HI hold the address as the request carried it,
PA[5:0] included. The opcode of a RSP flit is 4 bits and that of a DAT flit 3 bits, zero-extended in UNEXP_INFO.
UNEXP_COUNT adds every unexpected flit found in a cycle, and section 9.4 gives which of them
UNEXP_INFO logs.

11.1 Taking a core offline
--------------------------

To take core c offline, software flushes its cache, stops its requests, sets its OFFLINE bit and
starts a purge of c. From then on requests from c are refused with the offline check, snoops are
not sent to c, and its credits are cancelled (section 8.5). A core must still answer any snoop it
received before the bit was set. Clearing the bit brings the core back, and it starts with no
credits.

11.2 Purge
----------

Writing 1 to CTRL.PURGE_START (with PSTRB[0] set) while STATUS.SCRUB_DONE is set and no purge is
busy starts a purge of the core held in PURGE_TARGET at that write. STATUS.PURGE_BUSY is set and
STATUS.PURGE_DONE is cleared. A start before STATUS.SCRUB_DONE is set, or while STATUS.PURGE_BUSY is
set, is refused. It sets IRQ_STATUS.PURGE_REFUSED and changes nothing else, and a running purge
goes on with its own core. A write to PURGE_TARGET during a purge applies to the next start.

The purge makes one purge operation on each set, in set order from 0 to the last set (2,047, or 255
in the layout configuration). STATUS.PURGE_BUSY falls and STATUS.PURGE_DONE rises when the
operation on the last set has been decided. PURGE_DONE stays set until the next accepted start or
reset. At that point no way and no valid victim entry holds a pointer to the purged core, except
as listed below, unless a request of that core has added it again. A re-install (section 9.5) made
after the purge operation on its set never lists the purged core.

A purge operation on set S for core C reads row S and changes it as follows, and writes it back
whole:

* C is removed from every way as an Evict from C would remove it. EX(C) and SH1(C) become INV.
  SH2 and SH3 lose the pointer to C, and the pointers in higher slots move down. Tags and other
  formats, COARSE included, are unchanged. A way pinned by a back-invalidation in place is left as it is, because
  that back-invalidation removes every copy.
* Every valid victim entry of set S is changed in the same way, and an entry left INV becomes free.
  Draining entries are left as they are.
* When the purge leaves ways INV that held a line and that no tracker or CompAck entry holds
  locked, the lowest-numbered of them is refilled as section 10.4 gives. The candidate is the
  lowest-numbered valid victim entry of set S that is not locked, and it moves in its purged form.
  If the purge leaves that entry INV, it is freed and no way is refilled. The refilled way is the
  only one that the purge touches in the PLRU.
* A way or victim entry that the purge leaves INV while a tracker or CompAck entry holds it locked
  is neither refilled nor allocated until that lock drops.

A purge operation has no effect at the ports, and it is no wake event for a parked lookup. It competes for the single directory port with the
requests. While a purge operation waits, the port grants it after at most three grants to other
operations, so a purge takes at least one port access in every four under full load. While no purge
runs, the purge takes no port cycle and the request timing of section 13 is unchanged.

=====================================================================================================
12 Reset
=====================================================================================================

The slice has one clock domain and one reset. While ``rst_n`` is low, every valid and ready output
is low (``req_in_ready``, ``snp_out_valid``, ``rsp_in_ready``, ``rsp_out_valid``, ``dat_in_ready``,
``dat_out_valid``, the AXI valid and ready outputs, and ``apb_pready``), and ``irq_err`` is low. No
port accepts a transfer during reset. Assertion takes effect asynchronously. Release passes a
two-stage synchronizer, so the logic leaves reset at the second rising edge of ``clk`` at which
``rst_n`` is high. The cycle after that edge is the first cycle after reset.

The ready outputs below rise at fixed cycles after reset, as given in the table.

======================================== =================================================
Output                                   First cycle in which it can be high
======================================== =================================================
``apb_pready``                           Second cycle after reset, in an access phase
``rsp_in_ready``, ``dat_in_ready``,      Second cycle after reset
``m_axi_rready``
======================================== =================================================

Reset drops every transaction and every credit, and returns every register to its reset value. The
environment must be reset with the slice: caches are emptied without writebacks, flits in flight on
the mesh are dropped, requesters forget their outstanding requests and credits, and the memory
drops its outstanding AXI transactions. Memory contents may be kept.

After reset the slice scrubs the directory. It writes every row once with all-zero data, which is
INV entries with valid check bits and a zero PLRU. All banks are written in the same cycles, so the
scrub takes 256 cycles (128 in the layout configuration, section 10.2).
When the scrub is done, STATUS.SCRUB_DONE is set and ``req_in_ready`` may rise. While the scrub
runs, the slice handles the items below:

* An APB access phase completes in the cycle in which it is presented, from the second cycle after
  reset. The scrub does not block the registers.
* RSP in and DAT in flits are taken from the second cycle after reset and dropped as unexpected
  (section 9.4).
* A purge start is refused (section 11).

No snoop, response, data or AXI access leaves the slice until the first REQ handshake.

=====================================================================================================
13 Targets
=====================================================================================================

The slice is designed for 384 MHz on ASAP7 in every configuration. The targets below are fixed by
the requirements, and the table gives the conditions under which each is measured. The measured
results are kept in the README, each with the make target that measured it.

============== ====================== ================================================================
Target         Figure                 Conditions
============== ====================== ================================================================
Latency        at most 7 cycles       A ReadShared to a line in neither directory, with the slice idle
                                      after the scrub. The REQ handshake is cycle 0, and the figure is
                                      the cycle in which ``m_axi_arvalid`` is first high for its read.
                                      Measured by make test.
Throughput     at least 0.45          Requests accepted per cycle with no RetryAck, measured by make
               requests per cycle     test under the conditions listed below.
Overflow       at most 1/5            CNT_BINV_OVF plus CNT_BINV_OTHER in the run with VIC_EN 1,
                                      divided by the same sum in the run with VIC_EN 0, on the same
                                      footprint test at 60% mean set occupancy with steady churn
                                      (about 19,660 lines tracked on average). Measured by make test,
                                      and on further placements of the lines by make regress.
Area           at most 28,000         Flip-flops outside the SRAM macros in the product
               flip-flops             configuration, by make synth.
============== ====================== ================================================================

The throughput test runs under the conditions below:

* 64 cores send requests, and the I/O requesters are idle.
* Each core has at most 8 requests outstanding.
* Every flit takes 4 cycles to cross the mesh in each direction.
* Memory returns the first R beat 80 cycles after the AR handshake and the B response 80 cycles
  after the last W beat, with no other back-pressure.
* Addresses are uniformly random lines among the 16 Mi lines (1 GiB) owned by the slice.
* 20% of the requests are WriteBackFull of lines held in UD, and the rest are ReadShared and
  ReadUnique in equal shares.
* The rate is counted over the run after the first 2,000 cycles, and the test also reports the
  RetryAck count and TRK_HWM.

The overflow test runs under the conditions below:

* 64 cores each read a fixed stream of 307 lines of the slice, 19,648 lines in all (60% of the
  32,768 ways). Each line is drawn uniformly at random from the lines of the slice, so the number
  of lines per set varies around the mean.
* Steady churn follows, in which each core sends a ReadShared of the next line of its stream and
  then an Evict of its oldest line if it still holds it, 100 times.
* A core sends its next ReadShared only while fewer than two of its requests are outstanding, and
  the Evict of a churn step follows it without waiting.
* The same streams run once with VIC_EN 1 and once, after a reset, with VIC_EN 0.
* The counts of the ratio are taken over the churn, and the test also reports the counts of the
  fill, the highest number of busy back-invalidation slots and the occupancy at the end.

=====================================================================================================
14 Home-side stashing
=====================================================================================================

Home-side stashing places a line in the cache of a named core, the stash target t, which did not
request it. An I/O requester can write a line and have the new line placed at t, and any
requester can have a line placed at t without writing it. The slice offers the line to t with a
snoop, and t accepts or declines, so a core never receives a line that it cannot take. The
requester gets its completion before the offer and never waits for t. A declined offer leaves
memory and the directory as the request without stashing would leave them.

14.1 Opcodes
------------

The stash requests are listed in the table below. The codes 0x0e and 0x0f stay undefined.

====== ===================== ======== ==============================================================
Code   Request               Class    Purpose
====== ===================== ======== ==============================================================
0x10   WriteUniqueFullStash  I/O      Write a whole line and offer the new line to t in UD
0x11   WriteUniquePtlStash   I/O      Write the bytes marked by byte enables and offer the new line
                                      to t in UC
0x12   StashOnceUnique       any      Offer the line to t, and on accept read it for t as ReadUnique
0x13   StashOnceShared       any      Offer the line to t, and on accept read it for t as ReadShared
====== ===================== ======== ==============================================================

The offer and its two answers use the snoop and response codes below, which no other message uses.

====== ================= ========= =================================================================
Code   Message           Channel   Purpose
====== ================= ========= =================================================================
0x6    SnpStash          SNP       Offer of a line to the stash target
0xb    StashAccept       RSP in    The target takes the line and names the TxnID for its CompData
0xc    StashDecline      RSP in    The target does not take the line
====== ================= ========= =================================================================

14.2 Fields
-----------

A stash request carries t in the bits of the ``size`` and ``amo_op`` fields, which only atomics use,
as the table below gives. Every other field is used as in section 3.2, and ``addr`` names the line
by PA[47:6].

=========== ======= ================================================================================
Field       Bits    Meaning
=========== ======= ================================================================================
stash_tgt   6:1     Core ID of the stash target, 0 to 63. Bits 6:4 are the ``size`` field and bits
                    3:1 the ``amo_op`` field of the other requests.
=========== ======= ================================================================================

Every value of ``stash_tgt`` names a core, so the field is not checked. A target that is offline is
handled as section 14.6 gives, and a target equal to the requester is allowed.

SnpStash goes to t alone, with ``txn_id`` the tracker index n and ``addr`` the line address.
``fwd_nid`` and ``fwd_txn_id`` are sent as zero and must be ignored. The table below gives the
fields of the other messages of a stash, in the notation of section 3.6. In it u is the TxnID that t
chose in its accept, and s the ``txn_id`` of the SnpStash.

=================== ========= ======== ======== ======== ============ ==============================
Message             tgt_id    txn_id   dbid     resp     err          Notes
=================== ========= ======== ======== ======== ============ ==============================
StashAccept         slice     s        u        I        OK           Sent by t
StashDecline        slice     s        0        I        OK           Sent by t
CompData to t       t         u        n or a   granted  per flit     ``be`` all ones, the same
                                                state    (section     ``dbid`` in both flits
                                                         9.2)
CompAck from t      slice     u        n or a   I        OK           As for a read
=================== ========= ======== ======== ======== ============ ==============================

The slice finds the tracker of an answer by its ``txn_id``, as for a snoop response, takes u from
its ``dbid`` field, and does not check its ``src_id`` (section 9.4). The CompData UD of WriteUniqueFullStash carries ``pass_dirty`` 1, because
memory is not written and t takes over the dirty data. It is the one message of the slice with
``pass_dirty`` 1 (section 3.6). A forwarding snoop sent on behalf of t carries ``fwd_nid`` t and
``fwd_txn_id`` u, so the owner's CompData reaches t with ``txn_id`` u and ``dbid`` n.

14.3 Flows
----------

A stash request takes one tracker and waits in its line's order like any other request (section
8.1). The tracker sends the requester r its Comp at the point that the flows below give, and then,
unless section 14.6 stops it, sends SnpStash to t. The SnpStash is not presented on SNP out before the cycle in
which that Comp enters the RSP out register. On StashAccept the tracker serves t as it would serve a
read by t. It sends t the CompData with ``txn_id`` u, t sends CompAck, and the CompAck table, the
way lock and the completion of section 6.9 apply. After StashDecline, or when no offer is sent,
nothing is sent to t. The tracker keeps the line until its last message, as a read does.

A StashOnceUnique or StashOnceShared makes no directory update before the answer. It reaches the
head once every earlier request to the line has completed. It then sends Comp I to r and the offer.
It does not wait for a back-invalidation of the line first, because it holds nothing until its
lookup, and its lookup after an accept waits for the back-invalidation as any lookup does (section
8.7). On StashAccept it makes its lookup as a ReadUnique (StashOnceUnique) or ReadShared
(StashOnceShared) from t with TxnID u, and from then on it is that read in every respect (sections
6.2, 6.3 and 6.9). The table below gives the outcomes.

============== ============================= ======================================= ==============
Answer         Directory                     Target sees                             Entry after
============== ============================= ======================================= ==============
No offer sent  no operation                  nothing                                 unchanged
StashDecline   no operation                  SnpStash                                unchanged
StashAccept    one lookup, as ReadShared or  SnpStash, then CompData (from the slice as the read
               ReadUnique from t             or forwarded by an owner), CompAck
============== ============================= ======================================= ==============

A write stash makes its lookup as the plain write does, and the lookup reads CTRL.STASH_EN and the
OFFLINE bit of t (section 14.6). When stashing is disabled or t is offline, the request does not go
ahead. It is then WriteUniqueFull or WriteUniquePtl in every respect (section 6.6), with the entry
INV, its Comp after the BRESP and no offer. Otherwise it goes ahead and writes EX(t) at its lookup.
Its snoops are those of the plain write, and they go to every core that the entry covers, t
included, so that t holds nothing when the offer arrives. The requester receives DBIDResp and sends
its data as for the plain write. It receives Comp OK once every snoop response is in and the data is
in the buffer, and for WriteUniquePtlStash once its memory write is entered. The table below gives
what follows for a write stash that goes ahead. A declined stash in it includes one whose offer was
not sent.

============================= ======================== ============================ ===============
Request and answer            Memory                   Target sees                  Entry after
============================= ======================== ============================ ===============
WriteUniqueFullStash accepted not written              SnpStash, then CompData UD   EX(t)
                                                       from the buffer, CompAck
WriteUniqueFullStash declined the whole line with      SnpStash, or nothing         INV, by a second
                              strobes all ones, as for                              operation
                              WriteUniqueFull
WriteUniquePtlStash accepted  written before the Comp  SnpStash, then CompData UC   EX(t)
                              as for WriteUniquePtl,   read from memory, CompAck
                              then read for t
WriteUniquePtlStash declined  written before the Comp  SnpStash, or nothing         INV, by a second
                              as for WriteUniquePtl                                 operation
============================= ======================== ============================ ===============

The memory read of an accepted WriteUniquePtlStash is held until the BRESP of its write (section
8.8), and its CompData is streamed or sent from the buffer as for any memory read.

A write stash that went ahead and is declined makes a second directory operation on its line while
it still holds the line and its way lock. The operation turns the EX(t) of the lookup into INV and
frees the way or victim entry, with the refill of section 10.4 for a freed way. It never needs
room, so it never waits for a free location or starts a back-invalidation. This is the one flow
with two directory operations. Without it a CleanUnique that t sent from SC before the stash's
SnpInvalidate would wait behind the stash, find EX(t), and be granted UC without data for a line
that t no longer holds (section 14.10).

14.4 Completion points
----------------------

A stash tracker completes, and frees its line for the next request, at the point given in the table
below.

=============================================== ===================================================
Request and outcome                             The tracker completes when
=============================================== ===================================================
StashOnce, no offer sent                        its offer has come to SNP out after its Comp and
                                                has been dropped there (section 14.6)
StashOnce, StashDecline                         the answer is received
StashOnce, StashAccept                          as the ReadShared or ReadUnique it becomes
Write stash that does not go ahead              as WriteUniqueFull or WriteUniquePtl
Write stash, StashAccept                        CompAck is received, or earlier when it hands over
                                                to a CompAck entry, as for a read
Write stash, StashDecline or no offer sent      its memory write is entered and its second
                                                directory operation has made its update
=============================================== ===================================================

The CompData of an accepted write stash is the last message that the tracker owes apart from the
CompAck, so it claims a CompAck entry as a read does. A forwarded StashOnce always carries the
tracker index, as a forwarded read does.

14.5 Rules for stash targets
----------------------------

The rules below extend the list of section 5.2, and the testbench requester checker checks them in
the same way.

12. A core answers every SnpStash with exactly one StashAccept or StashDecline carrying the
    ``txn_id`` of the snoop. It must decline when it holds the line in any state, when it has a
    request for the line outstanding, or when it has no room for the line. An outstanding request
    includes an Evict or WriteBackFull until it has completed (rule 5), a StashOnce until its Comp
    has arrived, and a request refused with RetryAck that has not been resent. Otherwise the core
    may accept or decline.
13. The ``dbid`` of a StashAccept carries a TxnID u that is unique among the core's transactions
    that have not completed (rule 8). From the accept until its CompAck is sent, the stash is the
    core's one outstanding transaction for the line (rule 6), so the core sends no request for the
    line in that time, an Evict or WriteBackFull included.
14. The core installs the CompData with ``txn_id`` u in the state that it carries (SC, UC, or UD,
    which makes the core responsible for the dirty data) and sends CompAck with the received
    ``dbid`` after both flits are in, as rule 3 gives for a read.
15. A core that is to be taken offline first declines every offer, then completes every stash that
    it has accepted (CompAck sent), and only then flushes its cache (section 11.1). It declines
    every offer that reaches it after that, also once its OFFLINE bit is set.
16. A core may send StashOnceUnique and StashOnceShared for a line in any state, naming any core,
    itself included. The request gets Comp I and sends no CompAck.

14.6 Enable bit and offline mask
--------------------------------

CTRL.STASH_EN and the OFFLINE bit of t are read at two points. The lookup of a write stash reads
them to choose between EX(t) and INV, and they are read again in the cycle in which the offer
would be loaded for SNP out, to decide whether the offer is sent. A write stash sends its offer only when both reads
allow it, so one that wrote INV sends no offer even if STASH_EN is set by then. A write to CTRL,
OFFLINE_LO or OFFLINE_HI is seen by every read made from the cycle after its access phase, and a
read in the cycle of the access phase may see either value.

After the offer only the answer decides. An accept is served whatever STASH_EN and the OFFLINE bit
of t are when it arrives, because t then waits for the CompData. A core that keeps rule 15 never
accepts once its OFFLINE bit is set. If one does, the slice still serves the accept, and the line is
then held by an offline core, which is the requester's error.

14.7 Errors
-----------

The errors of stash requests are handled as in the list below.

* Field checks. A write stash from a core fails the class check (code 1), and the other checks of
  section 9.1 apply as to any request. ``stash_tgt`` is not checked.
* Unexpected answers. A StashAccept or StashDecline whose ``txn_id`` names a tracker or slot with
  no offer outstanding is an unexpected flit (section 9.4). A StashAccept or StashDecline with
  ``err`` other than OK, and a SnpResp or SnpRespFwded whose ``txn_id`` names a tracker whose offer
  is outstanding, are logged as unexpected flits and count as a StashDecline of that offer. Snoop
  data never answers an offer, and it is dropped as section 9.4 gives.
* Memory write errors. A write stash that goes ahead sends its Comp with OK before its write has a
  response. A write error of that write (the write of WriteUniquePtlStash, or the write of a
  declined WriteUniqueFullStash) is logged in WERR_ADDR_LO and WERR_ADDR_HI and sets
  IRQ_STATUS.MEM_WERR, as for a writeback (section 9.3). A write stash that does not go ahead
  returns its write error in its Comp, as the plain write does.
* Memory read errors. The CompData to t carries the error of its memory read as section 9.2 gives
  for a read, and t keeps the granted state.
* Directory errors. A stash that has made its lookup re-installs a lost entry as section 9.5 gives,
  with EX(t) for a write stash before its answer or after an accept. A declined write stash needs
  no re-install, because its second operation finds the line in neither directory and writes
  nothing.

14.8 Registers
--------------

Stashing adds the register fields below to the map of section 11.

====== ================== ========== ============ ==================================================
Offset Name               Access     Reset        Fields
====== ================== ========== ============ ==================================================
0x008  CTRL               RW         0x00000001   [2] STASH_EN, stash enable, reset value 0. Bits
                                                  1:0 as in section 11.
0x0A0  CNT_STASH_OFFER    counter    0            SnpStash offers sent
0x0A4  CNT_STASH_ACCEPT   counter    0            StashAccept answers received and served
0x0A8  CNT_STASH_DECLINE  counter    0            StashDecline answers received, and the answers
                                                  counted as declines (section 14.7)
====== ================== ========== ============ ==================================================

An offer that is not sent is counted in none of the three. Each offer is counted once more, as an
accept or a decline, when its answer arrives. While no offer is outstanding and no counter has been
written since reset, CNT_STASH_OFFER therefore equals the sum of the other two. Stash requests are
counted in CNT_REQ and CNT_RETRY like any other request.

14.9 Ordering
-------------

The table below gives every case in which a stash meets another request, an offer, a
back-invalidation, a purge or an offline mark on one line or one core. Any other pair of events of
a stash has no defined order.

=========================================== ========================================================
Case                                        Outcome
=========================================== ========================================================
Request to the line ahead of the stash      The stash makes its lookup, or sends its Comp and
                                            offer, once that request has completed.
Request to the line behind the stash        The request waits until the stash has completed
                                            (section 14.4).
Request of t for the line open at the offer t must decline (rule 12). This covers a request waiting
                                            behind the stash and one refused with RetryAck. A write
                                            stash then writes memory and clears its entry, so t's
                                            request finds INV, and a CleanUnique from SC gets
                                            CompData (section 8.3). A StashOnce leaves the entry
                                            unchanged.
t holds the line at the offer               t must decline. Only a StashOnce meets this case,
                                            because a write stash has invalidated t before its
                                            offer.
Evict of t ahead of a StashOnce             The offer can reach t before the Comp of the Evict, and
                                            t then declines. After that Comp t may accept.
Entry lists t after a silent drop           A write stash snoops t like any holder. A StashOnce
                                            that t accepts is served as the read by t that finds
                                            this entry (EX(t) gives UC from memory).
Requester of a StashOnce owns the line      On accept the read for t sends the forwarding snoop to
                                            the requester, which answers as any owner does, also
                                            while its StashOnce is outstanding (rule 2).
StashOnce naming its own requester          The offer can arrive before the Comp, and the core then
                                            declines. After the Comp it may accept if it holds
                                            nothing.
Two stashes to one line                     Served in the line's order, so the second offer is sent
                                            after the first stash has completed. A write stash
                                            invalidates the copy that an earlier stash placed.
Several offers to one core                  At most one offer per line is outstanding at a core
                                            from this slice. Offers for different lines are
                                            independent.
Back-invalidation before the stash heads    A write stash waits for it at its lookup (section 8.7).
                                            A StashOnce sends its Comp and offer without waiting,
                                            and after an accept its lookup waits for it.
Back-invalidation during a StashOnce offer  Allowed, because a StashOnce holds no lock before its
                                            lookup. Its snoops may reach t, which answers as a core
                                            in I. After an accept the lookup waits for the
                                            back-invalidation and then finds INV.
Back-invalidation of a stash's entry        Not possible. The way or victim entry of a write stash,
                                            or of an accepted StashOnce, is locked from the lookup
                                            until the tracker or its CompAck entry completes.
EX(t) of a write stash needs room           Placed as any miss (section 10.4). It may demote a line
                                            or back-invalidate one, also when t declines later.
STASH_EN changes during a stash             As section 14.6 gives.
t offline before a write stash's lookup     The write stash does not go ahead.
t offline between the lookup and the offer  The offer is not sent. The write stash writes memory
                                            and makes its second directory operation.
t offline after the offer                   t must decline (rule 15). An accept is still served.
Purge of t while a write stash holds EX(t)  The purge turns EX(t) into INV and the way stays locked
                                            (section 11.2). The second directory operation then
                                            finds no entry and writes nothing.
Purge of t after an accepted stash          t has sent its CompAck before it was taken offline
                                            (rule 15). A purge before that CompAck arrives finds the
                                            entry locked and works as for a read.
Retry and credits                           A stash request is retried and credited as any request.
                                            Offers, answers and the CompData to t take no credit.
Reset                                       Every stash is dropped, with its offer, answer and
                                            CompData in flight (section 12).
=========================================== ========================================================

The Comp to r and the messages to t have no defined order at their receivers, because the mesh
keeps no order (section 8.1).

14.10 Protocol model
--------------------

The message model of the protocol covers the four requests, the offer, both answers and the
CompData to a core that sent no request. It was run in five configurations that meet the stash
flows with the reads, upgrades and evictions of the target, silent drops, retry, the CompAck table,
the victim directory with back-invalidation, and the offline mark and purge of the target. It found
no error in this section. The decisions below were made while writing it, and each of them is part
of this specification.

* A write stash snoops t with the other holders, and t answers before the offer. Without the
  snoop, t can decline while it still holds a copy that the write has made stale.
* The offer of a write stash follows every snoop response of the request, because it follows the
  Comp. A SnpInvalidate still on its way to t could otherwise remove the line that t has just
  installed. The model keeps this order and does not check the other one.
* A core declines while it has a request or eviction of the line outstanding, and an accepted
  stash is its one transaction for the line (rules 12 and 13). A core may always decline, which
  stands for having no room.
* A StashOnce sends its offer before its lookup and holds no lock until the lookup, so a
  back-invalidation of the line may start during the offer.
* The enable bit and the offline mask are read at the lookup and at the offer, and an accept is
  always served. An accept that is dropped leaves t waiting for CompData forever.
* A core to be taken offline declines every offer from then on (rule 15).
* The CompData of an accepted stash claims a CompAck entry as a read does.

Each counterexample in the table below was found by running the model with one of these rules
taken out. The top-level test named with it drives its trace.

============================================= =========================================
Counterexample                                Top-level test
============================================= =========================================
Declined write stash keeps EX(t)              ``top_stash_decline_cleanunique``
Write stash does not snoop t                  ``top_stash_target_holder``
Core accepts with a request outstanding       ``top_stash_busy_target``
Core accepts after it was marked offline      ``top_stash_offline_fence``
Accept dropped after STASH_EN is cleared      ``top_stash_accept_after_disable``
============================================= =========================================

The cases run as follows.

* Declined write stash keeps EX(t). Cores 0 and 1 hold the line in SC, and core 0 sends
  CleanUnique, which waits behind a WriteUniqueFullStash for core 0 from the I/O requester. The
  stash writes EX(0) and invalidates both cores. Core 0 declines, because its CleanUnique is
  outstanding, or STASH_EN is cleared before the offer, and the data goes to memory. Without the
  second directory operation the CleanUnique then finds EX(0) and gets Comp UC without data,
  although core 0 holds the line in I. This is design review case S1.
* Write stash does not snoop t. Core 0 holds the line in UC with EX(0), and a WriteUniqueFullStash
  for core 0 sends no snoop. The write is made while core 0 still holds its old copy.
* Core accepts with a request outstanding. Core 0 sends ReadShared, which waits behind a
  WriteUniqueFullStash for core 0. Core 0 accepts the offer although its ReadShared is outstanding
  and receives the line in UD. Its ReadShared then finds EX(0) and is served from memory, which the
  stash did not write, so core 0 replaces its line with stale data and the I/O write is lost.
* Core accepts after it was marked offline. A StashOnceUnique for core 0, which holds nothing,
  sends its offer. Core 0 is marked offline without having declined offers first, then accepts,
  and the read for core 0 gives it the line in UC while it is offline. This is design review case
  S2, reached with a StashOnce.
* Accept dropped after STASH_EN is cleared. A StashOnceUnique for core 0 sends its offer, core 0
  accepts, and STASH_EN is cleared before the accept arrives. A tracker that read the bit again
  would complete without CompData, and core 0 would wait for it forever. This is design review
  case S3.
