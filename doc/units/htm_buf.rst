Cell buffer
===========

``htm_buf`` holds the cell data in ``NUM_BANKS`` single-port banks of
``BANK_DEPTH`` x 512 bits, one ``htm_ram_sp`` each. A cell pointer names its
bank in the high ``BANK_W`` bits and its word in the low ``INDEX_W`` bits. The
unit has no control state beyond its pipeline valid bits. Which bank may be
written or read in a cycle is decided by ``htm_ing`` and ``htm_rd``.

Pipeline
--------

The macros are spread over a large area, so no path runs unregistered from a
port to a macro or from a macro to an output lane. A write crosses the buffer
in three register stages and a read returns in five. Every bank input
(enable, write enable, address and write data) comes straight from a flop,
because the address fans out to all the macros of a bank.

=====  =======================================  ==================================
cycle  write seen on ``ing_buf_wr_*`` in w      read seen on ``rd_buf_rd_*`` in r
=====  =======================================  ==================================
0      bank decoded, port register              choice of the write or read
                                                address, bank input register,
                                                output lane decoded one-hot
1      group crossbar (ports into the bank      bank access
       pairs), pair register of the group
2      choice of the write or read address,     macro output register
       bank input register
3      bank access                              first select level (the four
                                                banks of a group into each lane),
                                                group register
4                                               second select level (the groups
                                                into each lane), return register
5                                               ``buf_rd_ret_*``
=====  =======================================  ==================================

``BUF_WR_LAT`` (3) is the cycle count from the port to the bank access of a
write and ``BUF_RD_LAT`` (5) the count from issue to return of a read. A write
seen in cycle w and a read issued in w + 2 meet at the bank, so ``htm_rd``
issues no read to a bank written ``BUF_WR_LAT`` - 1 cycles before. A bank
with a write takes the write address.

Each group of four banks holds one write register per bank pair, not per bank.
A pair is written by at most one port a cycle (its owner in the rotation, or
the port it was lent to), so one lane per pair carries every write. At 32 banks
there are eight groups and the second select level takes one of eight. The
read crossbar uses lane selects decoded before their register. Only the valid
and enable bits are reset. Data, indices and tags are not.

The unit holds about 43,500 flops of data at the default build: 4,096 at the
ports, 4,096 in the pair registers, 4,096 at the bank inputs (the write data
register of a bank loads in every cycle, so the two banks of a pair share
one), 8,192 beside the macros, 18,432 in the group registers and 4,608 in the
return registers.
The group registers are the largest part, because each of the four groups
holds one word for each of the nine lanes.

``make synth-unit UNIT=htm_buf`` at the slow corner gives 169,648 cells,
44,945 flops and 256 macros, and meets 2,083 ps with 952 ps to spare (worst
endpoint a bank select of a port register, from ``ing_buf_wr_cell``). With
enables on the wide registers it gave 217,501 cells, 49,041 flops and 715 ps.
The layout is in the sign-off notes.

Rules the neighbours keep
-------------------------

* No two ports name one bank pair in a cycle. The ingress rotation over bank
  pairs and the one-pass match of spare pairs guarantee it.
* No read is issued to a bank in the cycle that a write seen on the port two
  cycles before reaches it. The bank would take the write and the read would
  return stale data with a valid tag.
* A cell is not read in the cycle of its write on the port or in the cycle
  after, because that read reaches the bank before the write.
* No two reads of one cycle name the same output lane. The lane would return
  the OR of both words.

The bound checker checks these on the ports and again at the banks.

Verification
------------

The bound checker ``htm_buf_sva`` asserts the following.

==========================  ===================================================
property                    rule
==========================  ===================================================
a_one_writer_per_bank       no two ports write one bank in a cycle
a_one_writer_per_pair       no two ports write one bank pair in a cycle
a_no_read_in_write_cycle    no read meets at its bank a write of
                            ``BUF_WR_LAT`` - 1 cycles before
a_no_read_at_bank_write     no bank gets a read and a write in one access
a_no_read_before_write      no read names a cell written on the port in the
                            same or the previous cycle
a_bank_write_enabled        a registered bank write is also enabled
a_write_reaches_bank        the bank writes are exactly the port writes of
                            ``BUF_WR_LAT`` cycles before
a_write_word                each with its index and word
a_one_read_per_lane         an output lane is named by at most one read
a_return_latency            a read returns on its lane ``BUF_RD_LAT`` later
a_return_tag                with the tag it was issued with
a_no_stray_return           and nothing returns without a read
==========================  ===================================================

``a_write_reaches_bank`` is the check that a write fixed at allocation is
never refused or delayed at its bank.

The unit has no testbench of its own. The read path testbench writes every
frame through ``ing_buf_wr_*`` and checks every byte that leaves, so it covers
the banks, both crossbars and the tag path at the builds listed in the read
path note.
