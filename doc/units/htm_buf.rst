Cell buffer
===========

``htm_buf`` holds the cell data in ``NUM_BANKS`` single-port banks of
``BANK_DEPTH`` x 512 bits, one ``htm_ram_sp`` each. A cell pointer names its
bank in the high ``BANK_W`` bits and its word in the low ``INDEX_W`` bits. The
unit has no control state beyond its pipeline valid bits. Which bank may be
written or read in a cycle is decided by ``htm_ing`` and ``htm_rd``.

Pipeline
--------

Writes and reads of one cycle reach the banks together, one cycle after they
appear at the unit. Every bank input (enable, write enable, address and write
data) comes straight from a flop, because the address fans out to all the
macros of a bank.

=====  ===================================================================
cycle  work
=====  ===================================================================
t      ``ing_buf_wr_*`` and ``rd_buf_rd_*`` appear. The write crossbar
       (AND-OR of the ports into each bank) and the choice of the write
       or read address are done here and registered into the bank input
       registers. The reads are registered with a one-hot output lane per
       bank.
t+1    bank access
t+2    read crossbar (AND-OR of the banks into each output lane, with the
       tag), registered at the end of the cycle
t+3    ``buf_rd_ret_valid``, ``buf_rd_ret_tag`` and ``buf_rd_ret_data``
=====  ===================================================================

The read latency is therefore ``BUF_RD_LAT``, three cycles. A bank with a
write takes the write address. The bank selects of the write crossbar are
decoded from ``ing_buf_wr_cell``, which leaves the ingress in a flop, so the
crossbar is a plain AND-OR tree of 512 bits over up to 16 ports. The read
crossbar, up to 32 banks into a lane, uses lane selects decoded before their
register. Only the valid and enable bits are reset. Data, indices and tags are
not.

Synthesized alone at the slow corner against 2,083 ps, the unit meets the
clock with 908 ps to spare. Before the bank input registers the full build
missed by 141 ps at a bank address pin, after the write crossbar and the
address choice. The port budgets of the unit constraints were not applied in
the unit run, so the crossbar paths from the ports were not timed there.

Rules the neighbours keep
-------------------------

* No two ports name one bank in a cycle. The ingress rotation over bank pairs
  guarantees it.
* A bank written in a cycle is not read in that cycle. The bank would take
  the write and the read would return stale data with a valid tag.
* No two reads of one cycle name the same output lane. The lane would return
  the OR of both words.

The first two are checked on the ports and again at the banks by the bound
checker.

Verification
------------

The bound checker ``htm_buf_sva`` asserts the following.

==========================  ===================================================
property                    rule
==========================  ===================================================
a_one_writer_per_bank       no two ports write one bank in a cycle
a_no_read_in_write_cycle    no read names a bank written in the same cycle
a_no_read_at_bank_write     no bank gets a read and a write in one access
a_bank_write_enabled        a registered bank write is also enabled
a_bank_write_delay          the registered bank writes are those of the cycle before
a_one_read_per_lane         an output lane is named by at most one read
a_return_latency            a read returns on its lane ``BUF_RD_LAT`` later
a_return_tag                with the tag it was issued with
a_no_stray_return           and nothing returns without a read
==========================  ===================================================

The unit has no testbench of its own. The read path testbench writes every
frame through ``ing_buf_wr_*`` and checks every byte that leaves, so it covers
the banks, both crossbars and the tag path at the builds listed in the read
path note.
