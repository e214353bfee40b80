Chivilcoy-BP architecture
=========================

Chivilcoy-BP decodes one syndrome window per job. The host loads a packed
edge table and per-job priors through the memory port, commits the code
through the register port, submits jobs with their settings, and streams one
syndrome packet per job, tagged with the job's tag. The block answers every
job with one result packet, in submission order. A job runs row-layered
normalized min-sum over the resident table and, when plain BP fails, a
bounded depth-first search of forced-flip trials that restart from saved
snapshots.

The block has one 64 MHz clock and one synchronous reset. Both builds come
from one RTL through top-level parameters and the ``CHV_SMALL`` define.

Block diagram
-------------

::

    s_axil --> chv_regs_q --job--> chv_bt <-------- chv_osc (candidates)
                 ^   |               |  snapshot memory
      completion |   | commit        v
    s_axi  --> chv_code --rows, flags, priors--> chv_vnu <--> chv_cnu
                                                   |  hard decisions
    s_axis --> chv_synd <--------------------------+--> m_axis
                                                        irq from chv_regs_q

Edge table and layers
---------------------

The check matrix is packed by the host into W rows. A row has ``LANES``
slots and up to ``LANES/4`` checks in contiguous slots, so a check never
spans two rows. Variable v lives in posterior bank ``v mod LANES``, and the
slots of one row name distinct banks, so one row reads and writes every
posterior it needs in one cycle. A layer is a run of rows in which no
variable repeats. The hardware keeps exact sequential semantics across rows,
so the layer rule only guarantees that rows inside a layer never stall on
each other. The host orders rows so that rows sharing variables are at least
two apart.

``W_MAX`` is chosen for the worst packing within the build's limits. Four
weight-13 checks fill 52 of 64 slots, so 16,384 edges can need 316 rows in
the large build. In the small build a check of weight 9 to 16 takes a row of
its own, so 512 checks can need 512 rows.

When the code is committed, a check pass reads the table forward, one
descriptor a cycle, and then backward (about M + W cycles), finds every table
fault and marks each slot as
the first or last occurrence of its variable. These marks drive the late-flip
test, the history update and the snapshot organization.

Sweep pipeline
--------------

A sweep issues the W rows in order, one per cycle, into a seven-stage
pipeline (issue, decode, read, scan, write back, parity, offer). The
posterior loop from a read to a forwardable write is two cycles, so a row
that needs a variable written by the row directly ahead stalls one cycle and
then reads the value being written. A pending bit per variable, set at the
read and cleared at the write, finds these hazards, including those across
layers and across sweeps.

Inside plain BP and inside a trial the next sweep issues directly behind the
previous one. Only its first write-back waits one cycle for the previous
sweep's decision (stop, new minimum, snapshot capture and the hard-decision
copies), which is taken one cycle after the last row's parity stage. Between
trials, at job start and at job end the pipeline drains, because the next
trial's source and candidate depend on the finished trial.

Stop rule and unsatisfied count
-------------------------------

Every check is evaluated twice per sweep. The fast path evaluates its
parity right after its own update. When every check is satisfied at its
update and no late flip happens (a hard-decision change at a slot that is not
its variable's first occurrence), the sweep's final decision satisfies the
syndrome and the job stops at once. The exact path evaluates, during sweep
k+1, every check on the final hard decisions of sweep k, which each variable
keeps from its last occurrence. It gives the exact unsatisfied count X_k of
sweep k, the weight of ``H e_k + s``, and stops the job with e_k when X_k is
zero.

Every decision that depends on the count is therefore taken one sweep late:
the new minimum, the snapshot that is kept, the best hard decision and the
candidate list of sweep k are settled at the boundary after sweep k+1. The
last sweep of a phase (plain BP, or one trial) has no next sweep, so a
parity-only pass over the table follows it when the phase ends without
success. The pass changes no state. It evaluates the exact parities, makes
the offers and captures the state of that sweep. The first sweep of a trial
evaluates the previous phase's last sweep, which its pass has already
decided, so its count, offers and list are dropped.

Snapshots and search
--------------------

A snapshot is the complete BP state at a sweep boundary: every check-state
row and the posterior of every variable in the table, stored per row as the
posteriors read at first-occurrence slots. The state of sweep k is captured
during sweep k+1 (or its pass) by writing what that sweep reads, and it is
restored during the first sweep of a trial by reading the slot instead of
the working state. Neither costs a cycle.

The snapshot memory has ``SNAPSHOTS + 2`` slots behind a slot map: one per
search level and two spares used in turn. Sweep k is captured into a free
spare while it is still undecided. When its decision finds a new minimum,
the spare and the slot of the level being built change places in the map,
and the list of sweep k is kept with it. Otherwise the spare is free again.
Because sweep k+2 already captures into the other spare while sweep k is
decided, no capture overwrites a live base or an undecided sweep. The first
write-back of each sweep waits for the previous decision, which frees or
swaps its spare in that cycle, so a spare is always free and capture writes
are never held, on tables of any length.

Level 0 is plain BP's best sweep. A trial at level d restores slot d, forces
one candidate's prior to saturation against its base hard decision, and runs
a bounded number of sweeps. A trial whose best sweep lowers the level's count
pushes a deeper level with that sweep's state. Candidates are the most
oscillating variables that touch a check left unsatisfied by the base
sweep's final hard decision, kept as an exact K-best list per sweep, with
ties broken by a job-seeded LFSR.

Memories
--------

=================  ===========================================  ======
Memory             Large build                                  Ports
=================  ===========================================  ======
edge table         320 rows of 64 indices and 16 descriptors     1P
occurrence flags   320 rows of 128 bits                          1P
priors             2 buffers of 64 rows of 64 x 6 bits           1P
check state        320 rows of 64 signs and 16 x 14 bits         2P
snapshots          6 x 320 rows of check state and 64 x 8 bits   1P
per-variable       64 banks x 64 rows x 19 bits, flops
hard decisions     last and best, 4096 bits each, flops
syndromes          2 x 2048 bits, flops
=================  ===========================================  ======

Memories over 4,096 bits map onto the IHP SG13G2 SRAM macros in synthesis.
The per-variable state stays in flops because every row touches up to
``LANES`` banks at arbitrary rows in one cycle.

Cycle budget
------------

A sweep takes at most ``2W + 1`` issue cycles (one stall per row and the
hold of its first write-back) plus a fixed boundary slot, which gives IC in
the interface specification. Restores
overlap the first sweep of their trial. The window before each trial holds
the parity-only pass of the previous phase, the list latency, the trial
decision, pops and the candidate's prior read, and is at most IC. RC holds
the initialization (one bank row per cycle), these windows, the final pass,
the result packet and a fixed number of pipeline cycles.
