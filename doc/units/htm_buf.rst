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
appear at the unit.

=====  ===================================================================
cycle  work
=====  ===================================================================
t      ``ing_buf_wr_*`` and ``rd_buf_rd_*`` appear. The writes are
       registered with a decoded one-hot bank select per port, and the
       reads with a one-hot output lane per bank.
t+1    write crossbar (AND-OR of the ports into each bank), then the bank
       access. A bank with a write takes the write address.
t+2    read crossbar (AND-OR of the banks into each output lane, with the
       tag), registered at the end of the cycle
t+3    ``buf_rd_ret_valid``, ``buf_rd_ret_tag`` and ``buf_rd_ret_data``
=====  ===================================================================

The read latency is therefore ``BUF_RD_LAT``, three cycles. The selects are
decoded before each register, so both crossbars are plain AND-OR trees of 512
bits: up to 16 ports into a bank and up to 32 banks into a lane. Only the
valid bits are reset. Data, indices and tags are not.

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
a_one_read_per_lane         an output lane is named by at most one read
a_return_latency            a read returns on its lane ``BUF_RD_LAT`` later
a_return_tag                with the tag it was issued with
a_no_stray_return           and nothing returns without a read
==========================  ===================================================

The unit has no testbench of its own. The read path testbench writes every
frame through ``ing_buf_wr_*`` and checks every byte that leaves, so it covers
the banks, both crossbars and the tag path at the builds listed in the read
path note.
