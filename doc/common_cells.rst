==========================
Malkoha-HN common cells
==========================

1 Overview
==========

The common cells are small building blocks shared by the units. Each cell is
one module in ``rtl/common/``, listed in ``rtl/common.f`` together with the
simulation models of the RAM macros in ``rtl/macros/``. Every sequential cell
takes the clock ``clk`` and the active-low asynchronous reset ``rst_n``.
Control state is reset and data registers are not.

The cells are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Cell
     - Function
   * - ``mhn_sp_ram``
     - Single-port RAM wrapper over the ASAP7 macros or flops
   * - ``mhn_rf_ram``
     - One-read, one-write RAM with a bit mask over the ASAP7 register files
   * - ``mhn_secded_enc``, ``mhn_secded_dec``
     - Extended Hamming code, encode and decode
   * - ``mhn_plru_tree``
     - Tree pseudo-LRU with an eligibility mask
   * - ``mhn_rr_arb``
     - Round-robin arbiter
   * - ``mhn_fifo``
     - Synchronous FIFO with valid/ready on both sides
   * - ``mhn_skid``
     - Skid buffer at full throughput with a registered ready
   * - ``mhn_rst_sync``
     - Reset synchronizer

2 Single-port RAM
=================

2.1 Operation
-------------

One access is made per cycle. A write stores the whole row, because the
macros have no write mask. Read data is registered inside the array and is
valid in the cycle after the access reaches the array. It then holds until
the next read, and is undefined after a write.

The parameters are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - 256
     - Rows
   * - ``WIDTH``
     - 879
     - Bits per row
   * - ``REGISTER_INPUTS``
     - 0
     - 1 registers the access before the array, so read data is valid two
       cycles after the access is presented

The directory presents its row address at D0 and reads the row at the end of
D1. It gets that timing either by ``REGISTER_INPUTS = 1`` with the address
presented in I1, or by registering the address itself.

The ports are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``access_enable``
     - in
     - 1
     - An access is made this cycle
   * - ``access_write``
     - in
     - 1
     - The access is a write
   * - ``access_address``
     - in
     - ``$clog2(DEPTH)``
     - Row
   * - ``access_data``
     - in
     - ``WIDTH``
     - Write data
   * - ``read_data``
     - out
     - ``WIDTH``
     - Read data

2.2 Array selection
-------------------

The array is chosen from ``DEPTH`` and ``WIDTH`` as the table below shows.
Any other size with 4,096 bits or more stops elaboration with an error.

.. list-table::
   :header-rows: 1

   * - Size
     - Array
     - Example
   * - Under 4,096 bits
     - Flops
     - Small tables
   * - ``DEPTH`` = 256
     - ``fakeram7_256x256`` macros from bit 0 up, the rest of the width in
       ``fakeram7_256x34`` macros
     - 879-bit directory bank of the full build: 3 wide and 4 narrow macros,
       25 bits unused
   * - ``DEPTH`` = 128
     - ``fakeram7_128x64`` macros side by side
     - 879-bit directory bank of the layout build: 14 macros, 17 bits unused

Under ``SYNTHESIS`` the macro files declare ports only, so synthesis uses the
library cells of the same names. In simulation they are behavioural models.

2.3 Testbench access
--------------------

The wrapper holds no testbench access. The testbench binds
``mhn_sp_ram_backdoor`` (``dv/chk/``) into every instance as ``u_backdoor``.
It reaches the flop array or the ``mem`` array of each macro model by
hierarchical name and offers two tasks:

- ``write_row(row, row_data)`` stores ``row_data`` in every tile of the row.
- ``read_row(row, row_data)`` returns the row in ``row_data``.

Each task triggers an event on which a process of every tile copies its part,
so it takes no simulation time but some delta cycles. One process at a time
may call them, and not at time 0, when the tile processes may not yet wait on
the events. A row must not be written in the same cycle as a port access to
it. ``mhn_dir_row_backdoor``, bound into ``mhn_dir`` as ``u_row_backdoor``,
gives the same two tasks by set, and the top-level environment passes its
callers through one at a time.

3 Register-file RAM
===================

3.1 Operation
-------------

``mhn_rf_ram`` has one write port and one read port on ``clk``, so one write
and one read can be made in every cycle. A write stores the bits whose
``write_mask`` bit is high and leaves the rest of the row unchanged. Read data
is registered inside the macros and is valid in the cycle after the read. It
then holds until the next read, also across writes to the same row. A read in
the cycle of a write to the same row returns the row as it was before that
write, so a row written in cycle t can be read from cycle t+1. The wrapper has
no reset, and the rows are undefined until written.

The parameters are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - 16
     - Rows, 2 to 32
   * - ``WIDTH``
     - 256
     - Bits per row
   * - ``ADDRESS_WIDTH``
     - ``$clog2(DEPTH)``
     - Address bits, at most 5

The ports are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``write_enable``
     - in
     - 1
     - A write is made this cycle
   * - ``write_address``
     - in
     - ``ADDRESS_WIDTH``
     - Row written
   * - ``write_data``
     - in
     - ``WIDTH``
     - Write data
   * - ``write_mask``
     - in
     - ``WIDTH``
     - Bits written, one per data bit
   * - ``read_enable``
     - in
     - 1
     - A read is made this cycle
   * - ``read_address``
     - in
     - ``ADDRESS_WIDTH``
     - Row read
   * - ``read_data``
     - out
     - ``WIDTH``
     - Read data, valid in the cycle after the read

3.2 Array
---------

The array is ``fakeregfile_32x46`` register-file macros side by side, as many
as ``WIDTH`` / 46 rounded up, each on rows 0 to ``DEPTH`` - 1 of its 32. The
padding bits above ``WIDTH`` have a mask of zero and are never written. Both
macro clocks are ``clk``. A ``DEPTH`` outside 2 to 32 or an
``ADDRESS_WIDTH`` over 5 stops elaboration with an error. There is no flop
array for small sizes. The data buffer's store of 16 rows of 256 bits takes 6
macros, with 20 bits and 16 rows unused.

The macro pins are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Pin
     - Direction
     - Width
     - Meaning
   * - ``wclk``, ``rclk``
     - in
     - 1
     - Write and read clocks
   * - ``wen_in``, ``waddr_in``
     - in
     - 1, 5
     - Write enable and row
   * - ``wdata_in``, ``wmask_in``
     - in
     - 46, 46
     - Write data and bit mask
   * - ``ren_in``, ``raddr_in``
     - in
     - 1, 5
     - Read enable and row
   * - ``rdata_out``
     - out
     - 46
     - Read data

Under ``SYNTHESIS`` the model declares its pins only, so synthesis uses the
library cell of the same name. In simulation the model writes the masked bits
and registers the read data on the rising edge, and the read samples the row
before the write of the same edge.

3.3 Testbench access
--------------------

The wrapper holds no testbench access, and no backdoor is bound into it. The
data buffer's bound checker ``mhn_dat_chk`` keeps its own shadow copy of the
array and compares every read with it (Malkoha-HN Microarchitecture: Unit
Interfaces, section 5).

4 SECDED
========

The code is an extended Hamming code. Data bit i sits at the i-th codeword
position that is not a power of two, and check bit j (below the top one) is
the parity of the data bits whose position has bit j set. The top check bit
is the parity of all data and check bits. The check matrix is the constant
table ``DataColumn`` in ``rtl/common/mhn_secded_pkg.sv``, and
``mhn_secded_pkg::check_width()`` gives the check width for a data width.
Data widths from 2 to 57 bits are supported. 47 data bits take 7 check bits.

The decoder outputs are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``syndrome``
     - Overall parity error in the top bit, error position below it
   * - ``single_error``
     - One bit flipped, and ``corrected_data`` holds the corrected data
   * - ``double_error``
     - Two bits flipped, or an odd number that names no codeword position
   * - ``corrected_data``
     - Data with a flipped data bit corrected

Exactly one of the two flags is set whenever the syndrome is not zero.

5 Tree pseudo-LRU
=================

``mhn_plru_tree`` is combinational, and the caller keeps the ``N - 1`` tree
bits. The bits are in heap order: node 0 is the root and node k has the
children 2k+1 and 2k+2. A node bit of 1 points at the upper half of its
subtree. ``N`` must be a power of two.

The victim walk follows the node bits but turns to the other subtree when the
preferred one holds no eligible way. ``victim_valid`` is low when no way is
eligible. A touch of ``touch_way`` points every node on its path away from
it, and ``plru_next`` is the new tree, equal to ``plru_state`` without a
touch.

6 Round-robin arbiter
=====================

``mhn_rr_arb`` grants the first requester at or after its pointer, in
increasing index order with wrap-around. ``grant`` is one-hot and
``grant_index`` is its index, both valid while ``grant_valid`` is high. When
``advance`` is high and a grant is given, the pointer moves to the index
after the grant. The pointer starts at index 0.

7 FIFO and skid buffer
======================

``mhn_fifo`` holds ``DEPTH`` entries of ``WIDTH`` bits. ``pop_valid`` and
``pop_data`` come from the storage without a register stage, and ``count``
is the number of entries. ``push_ready`` is a register, low in reset and in
the first cycle after it, so a depth-1 FIFO moves one entry every two
cycles.

``mhn_skid`` holds up to two words and passes one word per cycle while
``out_ready`` stays high. ``in_ready`` and ``out_valid`` are registers, and
``in_ready`` is low in reset and in the first cycle after it.

8 Reset synchronizer
====================

``mhn_rst_sync`` asserts ``sync_rst_n`` as soon as ``rst_n`` falls and
releases it on the ``STAGES``-th rising clock edge after ``rst_n`` rises
(two by default).

9 Verification
==============

Each cell but ``mhn_rf_ram`` has a self-checking testbench in
``dv/unit/common/``, listed in ``dv/tests.list``, and the cells with
handshakes or invariants carry the bound checkers of ``dv/chk/``. The table
below lists what each test covers. ``mhn_rf_ram`` and its macro model run
only inside the data buffer, in the data buffer and top-level tests, where
``mhn_dat_chk`` checks every read against its shadow copy.

.. list-table::
   :header-rows: 1

   * - Test
     - Cells
     - Checks
   * - ``common_sp_ram``
     - ``mhn_sp_ram``
     - Random accesses on 256x879 (macros, input stage), 128x879 (macros),
       32x54 and 16x63 (flops, one with input stage) against a row model,
       read latency, held data, both backdoor tasks, reset between
       accesses
   * - ``common_secded``
     - SECDED pair
     - Data widths 47, 57, 26 and 4: encoder against a reference built from
       codeword positions, every single and every double error on six words,
       3,000 random triple errors
   * - ``common_plru_tree``
     - ``mhn_plru_tree``
     - N of 2 and 4 exhaustively, 16 and 64 on 20,000 random cases, against
       a reference walk, and no victim equal to the way just touched
   * - ``common_rr_arb``
     - ``mhn_rr_arb``
     - N of 1, 3, 8 and 72 against a pointer model, starvation bound under
       full load, reset in mid-traffic
   * - ``common_fifo``
     - ``mhn_fifo``
     - Depths 1, 2, 3 and 8 against a queue model under changing rates,
       reset in mid-traffic
   * - ``common_skid``
     - ``mhn_skid``
     - Queue model under changing rates, one word per cycle on a stream,
       reset in mid-traffic
   * - ``common_rst_sync``
     - ``mhn_rst_sync``
     - Immediate assert, release after exactly ``STAGES`` edges, for 2 and 3
       stages
