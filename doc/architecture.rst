Microarchitecture
=================

The block runs in one clock domain. Syndrome packets are buffered as they arrive, turned into sparse
detection events, and grouped per patch and stabilizer type into windows. A closed window becomes a job
for the decode lane of its type. Each lane decodes one job at a time and hands its corrections to the
Pauli frame, which sends the update packets.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Holds
   * - Ingress
     - ``rk_ingress``
     - round-order state per patch, a 16-packet round buffer (one ``fakeregfile_128x64``) with a slot
       queue per patch, the previous outcomes of every patch, the distance masks
   * - Defect compressor
     - ``rk_defect_compressor``
     - one beat at a time and a 64-bit find-first-set
   * - Window manager
     - ``rk_window_manager``, ``rk_window_intake``, ``rk_window_jobs``, ``rk_window_loader``,
       ``rk_window_commit``, package ``rk_window_pkg``
     - a two-entry event skid buffer, per-patch stream and window state, defect rings per patch and
       type, erasure rings, an 8-entry job list shared by both types, one loader per lane, the cut
       bitmaps
   * - Decode lane (x2)
     - ``rk_decode_lane``, ``rk_lane_backend``, ``rk_lane_engine``, ``rk_lane_peel``,
       ``rk_lane_commit``, ``rk_lane_merge``, ``rk_cluster_engine``, ``rk_engine_load``,
       ``rk_engine_front``, ``rk_engine_grow``, ``rk_engine_fusion``, ``rk_engine_ports``,
       ``rk_uf_tracker``, ``rk_peeler``, ``rk_peel_arrival``, ``rk_peel_output``, package
       ``rk_peel_pkg``
     - node RAM, six edge banks, touched list, frontier and fusion lists, peel stack
   * - Pauli frame
     - ``rk_pauli_frame``, ``rk_frame_lane``
     - frame bits, a toggle bitmap and drain buffer per lane, per-round logical parity history
   * - Weight table and patch configuration
     - ``rk_weight_config``, ``rk_weight_table``
     - two weight-table copies per lane (one read by the growth engine, one read back by the update
       step to keep the equal-weight counts), counts of each weight value per patch and distance ring,
       16 pending entries per patch, active and pending configuration
   * - Host registers
     - ``rk_host_regs``, ``rk_host_stats``
     - AXI4-Lite slave, registers, counters, latency histogram
   * - Power and deadline controller
     - ``rk_power_ctrl``
     - unit enables, the 32-bit cycle stamp, per-lane budget counters

Every RAM sits behind ``rk_sram_1r1w`` or ``rk_sram_1rw``. Arrays over 4,096 bits are tiled onto the
ASAP7 ``fakeregfile_128x64`` and ``fakeram7_256x32`` macros, smaller ones stay in flops. A macro's read
data comes from a clocked output, and we treat it as a registered output. A write reaches the macros
one cycle after the wrapper takes it, from a registered copy per group of four macro rows, so no flop
drives the write pins of a whole RAM. A read in the cycle after a write, while the write still waits
in its copy, takes the new bits from the copy, so the users see the same timing as before.

Clocking and power
------------------

Every unit except the host registers and the power controller runs on its own gated clock from
``rk_clock_gate``. A unit reports busy while it holds any work, and the power controller raises its
enable one cycle after a wake (an input valid) or while it is busy. The top ANDs every input ready and
every statistics pulse of a unit with its enable, so that nothing is accepted or counted while its clock
is stopped. The weight tables stay clocked while either growth engine is busy, because the engines read
them. The enables reset to ones, so every unit is clocked from the second reset cycle on. The first
reset cycle keeps the enables of the cycle before, because a reset term in the power controller would
put the block's reset pin in front of every clock gate. A configuration written for an idle patch
wakes the weight unit from the top, which ANDs both idle flags with the unit's ``o_cfg_waiting``.

The Pauli frame registers the word that FRAME_DATA reads, so the host wakes the frame in the cycle of
the read's AR handshake. The frame's clock then runs in the cycle in which the word is taken, and the
host loads the registered word one cycle later.

A lane has three enables:

- the predecoder with the commit merge,
- the growth engine with the tracker, which the engine-enabled counters count,
- the peeler with the clear behind it.

The lane memories sit on a fourth gate, enabled while the engine or the peeler is. The lane takes the
ungated clock and the three enables from the top. The predecoder's gate sits in the decode lane, and
each unit of the lane backend holds its own gates: the engine gate and a memory gate for the touched
list in the engine unit, the peeler gate and a memory gate for the node RAM and the edge banks in the
peel unit, and a gate on the predecoder enable for the commit merge in the commit unit. Each of them is laid out with one clock root. The
engine clock stops while the peeler works, and a window that the predecoder resolves never wakes the
engine or the peeler. Inside the lane a handshake between two of these units masks the valid with the sender's
enable and the ready with the receiver's, so both sides see the same transfer. The peeler starts from
the level of the engine's commit state and holds its done until the engine has left that state,
because either clock may be stopped when the other changes.

Front end
---------

The ingress writes each accepted packet into the lowest free slot of the round buffer and appends the
slot to its patch's queue. The read side takes the oldest queue head, so rounds leave in arrival order
while nothing is held. While a change of enable, distance or mode is pending for a patch, its queue
head waits until the window manager reports that its intake has taken the end of the patch's previous
round (``o_round_taken``), and the heads of other patches pass it. The ingress counts per patch the
rounds between its read side and that report. The count keeps the ingress clocked and keeps the patch
from counting as idle, so a pending enable cannot come into force under a round that is on its way.

The slot and age of every queue head are kept in flops, loaded from their next values, so the pick
of the oldest head starts from registers. The start basis is judged for every queue head beside the
pick, and the pick only selects the basis-taken pulse of its patch, which the weight unit takes in the
same cycle.

The window manager takes events through a two-entry skid buffer, so ``o_evt_ready`` comes from a flop
and the compressor's queue pop does not wait on the intake's decisions. The buffer adds one cycle from
the port to the intake at one event per cycle. The intake offers the seal in the cycle in which the
closing round's end reaches it and waits in ``IN_SEAL`` only while the weight unit is not ready, so
the close is still taken one cycle after the round's end reaches the window manager.

Decode lane
-----------

The predecoder takes a job, asks the weight table to apply the updates sealed to that window, and
passes the engine the defects that it escalates and the window's erasures. The engine then repeats a growth pass over the frontier list and a fuse
pass over the fusion list until no cluster is odd without boundary contact.

- Growth reads a node's six edges in one cycle from six banks (four space banks by the parity of the
  data qubit's row and column, two time banks by the parity of the round) and its weights from the
  node-indexed table. Each frontier entry carries a root hint, so the cluster's activity comes from one
  node-RAM read. A small cache of recent unions keeps hints fresh.
- The tracker takes the recorded full edges in order, finds both roots with path splitting, and unites
  them by size in about 3 cycles a union on the one read port of the node RAM. Writes that are still in
  flight are forwarded to reads of the same entry.
- The peeler scans the touched list once, walks every tree from its first listed node with a RAM stack,
  and emits the corrections that pass the region filter. Edges between a tree's start and its boundary
  edge are held back until the tree's parity is known, so the result equals a walk rooted at the
  boundary. A node costs a scan step, a push and a pop, and one replay step more when it lies on the
  held-back path, so a chain walked from its far end to its boundary edge takes 4 cycles a node.
- The peel unit (``rk_lane_peel``) clears every touched node and its six edges behind the
  peeler's scan, so the clear mostly overlaps the peel. The clear and the peeler's visited marks
  share the node RAM's write port. A run of two-node trees whose second nodes are listed later marks a
  node in every cycle and fills the clear's 16-entry FIFO, and the clear then reads the rest of the
  list again after the scan, one entry a cycle. The peel and clear together therefore take up to
  5 cycles a touched entry.
- The commit merge takes the predecoder's order records in job order. For an engine job it passes the
  peeler's packet, adds the predecoder's toggles before the END and its cut toggles before the
  CUT_DONE, and drops them when the window failed. For a window without the engine it makes the whole
  packet and the CUT_DONE itself. Both lane outputs leave from two-entry queues.

Nothing sweeps the node RAM or the edge banks except the scrub after reset, which takes 2,048 cycles.

The lane backend holds three units: the engine unit (``rk_lane_engine``) with the growth
engine, the tracker and the touched list, the peel unit (``rk_lane_peel``) with the peeler, the
clear, the node RAM and the edge banks, and the commit unit (``rk_lane_commit``) with the merge, the
commit start for the budget and the lane ready. The node RAM and the edge banks sit with the peeler because its
walk goes from the RAM output to the next read address through more logic in one cycle than the
engine's root lookups do. ``rk_lane_backend`` only connects the three, and it is laid out whole, so
that one clock-tree synthesis balances the engine's flops against the peel unit's RAM registers.

Predecoder
----------

The predecoder sits in front of the engine in each lane. It takes the job from the window manager,
asks for the job's weight apply, and then either hands the job to the engine unchanged or runs its
defects through a 32-entry isolation array. Pairs and singles that it resolves become frame and cut
toggles for the commit merge, and only the escalated defects reach the engine. The unit is
``rk_predecoder``, with the array in ``rk_predecoder_array``.

- Every entry holds a defect, the number of other defects within R hops (0, 1 or more), the slot of the
  first of them and whether that one is adjacent. It also holds its own boundary distance plus one
  and a reach count (0, 1 or more) of other defects that it reaches or that reach it. An incoming
  defect is compared with all 32 entries in one cycle, in both directions, which updates both sides of
  each count. The boundary distance of the incoming defect is worked out on entry.
- Entries leave in load order once a defect above their round + H + 1 arrives, or when the defects end,
  with H = max(R, (d-1)/2) the horizon. By then the entry and its partner have seen every defect within
  R hops and every defect that can reach them. A pair is decided by its first defect, which marks the
  second one taken.
- A time pair's upper defect can still be reached by a defect exactly H + 1 rounds above it after the
  lower one has left. The array then raises an unpair, and the predecoder holds the array for one
  cycle and rewrites the lower defect's store entry as escalated. A time pair's cut record is therefore
  written when its upper defect leaves.
- Entries that are due lie more than H + 1 rounds below every later defect, so defects keep entering
  while they leave, one of each a cycle. A full array with no entry due holds 32 defects in range, and
  the next defect is the overflow.
- The first boundary edge and the erasure test are worked out as a defect enters, to keep the retire
  step short. The job's erasure rounds are widened to H + 1 rounds either side when the job is taken.

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Holds
   * - Isolation array
     - 32 entries in flops
     - defect, near count, partner slot, direction to a later partner, first boundary edge, boundary
       distance, reach count
   * - Defect store
     - two regions of 320 x 13 bits, four to a word, two macros
     - every retired defect of a job with its escalate bit, one region filling while the other streams
   * - Correction store
     - 1,024 x 15 bits, four to a word, two macros
     - correction records of up to three jobs, read out in job order (a cut keeps its stabilizer in
       the qubit field)

The unit is split into an input side and an output side. The input side applies the weights, runs
the array and writes the order record and ``PRE_END``. For a job that goes to the engine it then
hands the job over and moves the rest of the load (erasures and ``LOAD_END``) into a 4-entry tail
FIFO. The output side sends the engine job, streams the escalated entries of the job's region, and
then empties the tail FIFO up to ``LOAD_END``. The input side can therefore take the next job while
the engine still receives the previous one, which brings a heavy d = 15 window (p = 0.3%) to about
1.65 cycles per defect in ``make run-tb_predecoder``.

- A job that bypasses the array is handed over with an empty region, and its whole load goes through
  the tail FIFO.
- A job with nothing escalated consumes its erasures and ``LOAD_END`` and goes to the merge only.
- After an overflow the write pointer of the correction store is rewound to the start of the job, the
  array drains into the defect store with every entry escalated, and the whole region is sent before
  the rest of the load.
- A job's defects enter only when no handoff is waiting, so its region is never the one being
  streamed.

A job is accepted only when the correction store has room for 321 more records, so a slow merge stalls
the predecoder's input and nothing is dropped. Because the window manager starts no window of a patch
before the previous one has committed in that lane, a weight apply made while the engine still works
on the previous job never touches that job's patch.

Timing
------

Every macro write is registered in its wrapper, and every lane output comes from a flop. A few unit
outputs still pass logic from a unit input, and we keep them because the paths are short.
``syn/comb_outputs.sh`` lists them, and ``make synth`` times them at the top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
     - Why the path is short
   * - ``rk_window_manager``
     - ``o_seal_valid``, ``o_round_taken``
     - the close decision from the active configuration (a distance compare) and ``i_seal_ready``.
       The event comes from the skid buffer's flops, so ``o_evt_ready`` is a flop output. The close
       entry adds the job list's input multiplexer to the decision, so ``o_stamp_valid``,
       ``o_stamp_id`` and ``o_stamp_time`` leave from flops one cycle after the insert
   * - ``rk_ingress``
     - ``o_busy``, ``o_patch_idle``
     - one enable bit and the first beat of the stream. Registering ``o_patch_idle`` would change
       when a patch counts as idle
   * - ``rk_host_regs``
     - ``o_frame_wake``
     - the AR handshake and a compare of the AR address with FRAME_DATA. The frame takes the word
       in the next cycle, so the wake cannot wait for the registered address
   * - ``rk_weight_config``
     - table read data
     - two gate levels after the RAM wrapper

Unit readies carry no reset term. The top masks each of them with the receiver's enable, a handshake
between two units in a reset cycle is cleared by the reset of both, and the top ANDs the block's
readies with ``i_rst_n`` at the pins, ahead of the units' reset trees.

Where a late unit input picks between results, as the commit start does in the power controller's
stamp list and the idle promotion does for the weight unit's change flags, the results are kept as
nets (``keep``). The mapper does not see input arrival times, and without the boundary it folds the
late input into the start of a long chain.
