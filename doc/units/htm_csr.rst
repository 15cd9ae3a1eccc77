htm_csr: APB registers
======================

``htm_csr`` is the APB4 slave of the block. It holds the plain registers, the
remap and threshold shadows, the commit requests, the error status and every
counter. The register map is that of the interface specification, section
"Register map". The active tables live in ``htm_sched`` and ``htm_adm`` and
are only read back here. Both copies of the schedule sit in the table RAM of
``htm_sched``, which ``htm_csr`` reaches through the schedule port.

Structure
---------

==============  ===========================================================
module          contents
==============  ===========================================================
htm_csr         address decode, access phase, schedule port, commits, error
                status and interrupt, read data registers
htm_csr_regs    global and per-class registers, schedule and threshold
                shadows, read views of the plain groups
htm_csr_res     running headroom sum and the threshold commit check
htm_csr_tbl     remap shadow, readback of both remap copies
htm_csr_cnt     counters, their read mux and the holding register
==============  ===========================================================

The register map is shared through ``rtl/include/htm_csr_map.vh``.

APB timing
----------

The address is decoded and the read word is selected in the setup phase, from
``PADDR`` itself, and loaded at its end into one register per group: the
global registers, the per-class registers, the threshold shadow and active
copy, the remap table, the port, output and global counters and the holding
register of the byte counters. Each unmapped word reads zero in its group, so no final select
follows the late address. The decode
result is registered as well, together with the low word address bits,
``PWRITE``, ``PWDATA``, ``PSTRB`` and a flag that the cycle was a setup phase.
A ``CTRL`` write that sets ``COUNTER_CLEAR`` is decoded into a flop of its own,
and so is a ``COMMIT`` write that sets ``SCHEDULE``.
In the access phase ``PRDATA`` is the OR of these registers, and writes
take effect at the end of the cycle from the registered decode, so no APB
input reaches a register other than these. A write merges its byte lanes
into the word read in the setup phase. The three registers of the plain
groups therefore load in the setup phase of a write too, and ``PRDATA`` masks
them in its access phase. Only APB writes change the writable
registers, so that word is still current. This relies on the master
following a setup phase with its access phase and holding the address and
data, which the bound checker asserts.

Schedule words are read through the schedule port of ``htm_sched``. The
request goes out in the setup phase, and in the access phase ``PRDATA`` is
``sched_csr_rdata``, the word view of the RAM output. A shadow write sends
its data and byte lanes with ``csr_sch_wr`` in the access phase, and
``htm_sched`` merges them into the word it read in the setup phase.

Every transfer completes with zero wait states, except a schedule shadow
access or a ``COMMIT`` write during the schedule copy (``sched_csr_busy``).
Such an access is held with ``PREADY`` low. A shadow access whose setup-phase
read met the copy reads the word again in the first cycle without it and
completes in the cycle after. A ``COMMIT`` write completes in the first cycle
without the copy. ``PREADY`` is otherwise the synchronized reset. It is low
for the whole reset period and high in the first cycle after it, which no flop
reset by that reset could achieve. ``PPROT`` is ignored. ``PSLVERR`` and
``PRDATA`` are zero outside the completing cycle of an access.

Counters are sampled at the end of the setup phase, so a read returns the
value before the increment of that cycle. The holding register of the byte
counters is loaded from the same setup-phase sample.

The decode flops have no reset and load in every cycle. A transfer whose
setup phase fell in the last cycle of the reset period completes normally
in the first cycle after it. One that waited longer in its access phase
completes in that cycle without effect, with zero read data and no error.
A master that starts transfers only after reset never meets this.

Decode
------

========  ===============  ====================================================
group     bytes            mapped words
========  ===============  ====================================================
global    0x0000-0x00FF    0x00 to 0x48 and 0x60 to 0x74
class     0x0100-0x01FF    +0x00 to +0x0C of each class
shadow    0x0200-0x02FF    +0x10 to +0x1C of each class
active    0x0300-0x03FF    +0x10 to +0x1C of each class, read-only
remap     0x0800-0x0BFF    destinations below ``NUM_DESTS``, shadow then active
counters  0x1000-0x1C0B    ports below ``NUM_PORTS``, outputs up to ``NUM_PORTS``
schedule  0x4000-0x7FFF    words 0 to ``NUM_PORTS`` of each slot, shadow then active
========  ===============  ====================================================

We read the per-class table as three blocks with one layout. The plain
registers sit at +0x00 to +0x0C of the 0x0100 block, and the threshold
shadows and their active copies at +0x10 to +0x1C of the 0x0200 and 0x0300
blocks. The other words of those blocks are unmapped.

A write merges the enabled byte lanes into the word as it reads back, then
keeps the bits of the register's fields. Unused bits read zero. A write with
no lane enabled changes nothing and is not an error.

``PSLVERR`` is returned, and nothing changes, for an unmapped address, a
write to a read-only register or a counter, a write to a shadow whose commit
is pending, and a ``COMMIT`` write that sets ``THRESHOLDS`` while the shadow
reservations leave less than ``MIN_SHARED``. In the last case no bit of that
write is set, and ``ERR_STATUS.THR_REFUSED`` is set with ``ERR_STATUS.APB``.

Commits and errors
------------------

The pending bits are set by ``COMMIT`` writes and cleared by
``sched_commit_done``. A request in the cycle of its own done pulse stays
pending for the next boundary, as the specification asks for a ``COMMIT``
write in a boundary cycle.

``csr_sched_commit`` is high in every access-phase cycle of a ``COMMIT``
write whose byte lane 0 is enabled and sets ``SCHEDULE``, the cycles in which
it waits for the copy included. Like the counter clear, it is decoded from
``PADDR``, ``PWRITE``, ``PSTRB`` and ``PWDATA`` in the setup phase into a flop
of its own, and it stays high while ``PREADY`` is low. ``htm_sched`` and
``htm_drain`` use it to hold back packet-path starts when the write starts a
schedule from idle, before the pending bit is set (see the unit note of
``htm_sched``, section "Handback rows"). The flag is raised for a write that
is refused with ``PSLVERR`` as well, which only holds those starts back.

The threshold check keeps a running sum of ``HEADROOM`` over the classes
marked lossless in the shadow. A write to ``LOSSLESS`` or ``ALPHA_HEADROOM``
takes the old contribution of its class out of the sum and puts the new one
in. To keep that write cycle to one select and one 19-bit add, the sum less
each class's contribution is registered for all eight classes in every cycle,
and the class is decoded one-hot in the setup phase. The registered values
are current in every access phase because two access phases are never
adjacent with zero wait states. In the next cycle the sum times ``NUM_PORTS`` plus ``MIN_SHARED`` is
compared with ``NUM_CELLS`` and the result registered. A shadow write and the
next ``COMMIT`` access are at least two cycles apart, so the check is current.
A ``MIN_SHARED`` of zero is never refused. The bound checker compares the
running sum with a full sum over the shadow in every cycle.

``ERR_STATUS`` bits are set by ``sched_ev_dup_row``, a refused threshold
commit, ``ing_ev_drop`` of ``DROP_HEADROOM`` on any port and every
``PSLVERR``. A set wins over a write-one-to-clear in the same cycle. ``irq``
is a flop of the OR of ``ERR_STATUS`` and ``ERR_ENABLE``.

Counters
--------

The event inputs are registered once, and the counters take them in the
next cycle. A read returns the value before the increment of its own access
cycle. The clear of a ``CTRL.COUNTER_CLEAR`` write is decoded in the setup
phase and fans out to every counter from a flop in the access phase. The
counters clear at the end of the access phase, so the next access, a read in
the very next cycle included, reads zero. The increments lost to the clear
are those of events that arrived in the setup phase. ``DUP_ROW`` adds the
number of uplinks flagged in a cycle.

Every other write takes effect at the end of its access phase as well, so
the next access sees it. This holds for the shadows, the plain registers,
the pending bits of ``COMMIT``, the write-one-to-clear of ``ERR_STATUS`` and
the schedule table, whose register write reaches the RAM at the end of the
access phase. Commits applied at once with no schedule running load the
active tables one or two cycles later, and ``COMMIT`` reads their bits set
until then.

Each byte counter is a low and a high word. The carry of the low-word add is
registered and goes into the high word one cycle later, so no cycle holds a
64-bit add. One holding register serves all byte counters. A read of any
``RX_BYTES_LO`` or ``TX_BYTES_LO`` loads it with the high word of that counter
plus any carry still pending, and a read of any ``*_BYTES_HI`` returns it.
The selected word and carry are registered at the end of the setup phase and
added in the access cycle, which is before any later access phase. The
low-word decode that enables the add is taken from the registered address, so
the late ``PADDR`` reaches only the word select. Software must read a low
word and then its high word without another low-word read in between.

Timing
------

Synthesized alone at the default build and the slow corner, with the unit
port budgets of the project, by ``make synth-unit UNIT=htm_csr`` (with
``SYN_THREADS=3``), the unit meets 480 MHz with a worst slack of +66.5 ps:

================  ===========  ============================================
instance          worst slack  endpoint
================  ===========  ============================================
htm_csr           +66.5 ps     ``prdata_rmp_q``, the remap select from
                               ``PADDR``
u_cnt             +177.2 ps    ``rx_bytes_lo_q``, the low-word add
u_res             +218.4 ps    ``res_sum_q``, the running sum
u_regs            +389.6 ps    ``csr_starve_ns``, a register write
u_tbl             +472.9 ps    ``csr_remap_shadow``, a shadow write
================  ===========  ============================================

These are slacks before repair, with wires estimated by fan-out. The layout
estimate of the same run meets the clock by 12 ps. The unit budget gives
``PADDR`` 40% of the cycle, where the top level gives it 30%.

Before the present read path the worst endpoint was the single counter read
register at -31 ps. Its path ran from ``PADDR`` through the decode of the
high byte-counter words to the select of the holding register, which also set
the load of the holding register (``hold_load_s1``, -17 ps). The holding
register now has a read register of its own, and its load takes the low-word
decode from the registered address. With that alone the plain read word was
the worst at -43 ps, through the class decode and the OR of the four plain
groups, and in a later run the counter word again at -51 ps, through the
select between ports, outputs and global counters. Each of those groups now
has a register, and ``PRDATA`` is the OR of eight registers, masked for writes,
and a select of ``sched_csr_rdata``. The whole block has not been synthesized
with it, where the output budget of ``PRDATA`` is tighter than in the unit
run.

Verification
------------

The bound checker ``htm_csr_sva`` covers ``PREADY`` (low in reset, and
otherwise only for a schedule shadow access or a ``COMMIT`` write during the
copy, for at most ``SCHED_COPY_CYCLES``), ``PSLVERR`` only in an access phase,
quiet ``PRDATA`` on writes and unmapped reads, address and data held from
setup to access, commit pending bits, shadows still while pending (no
schedule port write while the schedule commit is pending), the running
headroom sum and ``irq``.

A scratch testbench, kept outside the project, has its own model of the register map, written from
the register tables. It reads every mapped register after reset, reads every
unmapped word address of the 64 KiB space and writes 2,000 random unmapped
ones, writes every register three times with random data and byte lanes and
reads all back, and checks every ``csr_*`` bus field against the model. It
exercises pending refusals, done pulses in the cycle of a ``COMMIT`` write,
refused and accepted threshold commits, counters with random events in every
cycle, clears, the holding register with a low-word read in each cycle around
a carry into the high word, the error bits and ``irq``, and a second reset
with everything checked again.

==========================================  =========  ===========================
build                                       tool       result
==========================================  =========  ===========================
8 ports, 64 dests, 32,768 cells, seed 21    simulator  pass, 203,271 checks
8 ports, 64 dests, 32,768 cells, seed 24    Verilator  pass, 203,269 checks
16 ports, 128 dests, 4,096 cells, seed 22   simulator  pass, 319,669 checks
5 ports, 16 dests, 8,192 cells, seed 23     simulator  pass, 156,686 checks
==========================================  =========  ===========================

These runs are of the register block before the schedule port and the
registered read data, and they were not repeated. The top-level tests below
cover the current RTL.

Planted faults (no pending refusal, hold register from the wrong counter,
done winning over a new request, no counter clear, remap lane merge, refusal
with zero ``MIN_SHARED``, running sum blind to ``LOSSLESS`` writes, pending
carry left out of the holding register, events counted without their register
stage) were each caught.

The top-level tests in the simulator, run one by one with ``make test-one``,
on the current RTL:

=============================  ======  ========
run                            result  checks
=============================  ======  ========
top.regs.sim                   pass    5,637
top.csr_counter_clear.sim      pass    64,469
top.csr_clear_read.sim         pass    1,375
top.csr_reset_traffic.sim      pass    169,808
top.reset.sim                  pass    156,798
top.reset_ready_sinks.sim      pass    156,801
top.commit.sim                 pass    205
top.commit_alias.sim           pass    65,768
=============================  ======  ========

``csr_clear_read`` reads the counters in the access right after a
``COUNTER_CLEAR`` write, with back-to-back transfers. It failed on the
registered clear and passes with the clear decoded in the setup phase, also
with seeds 143 and 243.
