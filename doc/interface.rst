Rockledge-SCD interface specification
=====================================

Rockledge-SCD decodes four rotated surface-code patches in one clock domain. Syndrome packets enter on a
64-bit AXI4-Stream, frame updates leave on a 32-bit AXI4-Stream, and the host configures the block and
reads results over a 32-bit AXI4-Lite slave with one interrupt line. This document is written so that
the block can be verified from it. Where it states an order as free, a checker must accept any order.

Ports
-----

All ports are synchronous to ``i_clk``. ``i_rst_n`` is synchronous and active low and must be held low
for at least four cycles.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``i_clk``
     - 1
     - in
     - clock, 384 MHz
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_syn_tvalid``, ``o_syn_tready``
     - 1
     - in, out
     - syndrome stream handshake
   * - ``i_syn_tdata``
     - 64
     - in
     - packet beat
   * - ``i_syn_tlast``
     - 1
     - in
     - last beat of a packet
   * - ``i_syn_tuser``
     - 19
     - in
     - ``[1:0]`` patch, ``[17:2]`` round number, ``[18]`` final round of the stream
   * - ``o_frm_tvalid``, ``i_frm_tready``
     - 1
     - out, in
     - frame update stream handshake
   * - ``o_frm_tdata``
     - 32
     - out
     - header or toggle word
   * - ``o_frm_tlast``
     - 1
     - out
     - last word of an update packet
   * - ``i_axil_*``, ``o_axil_*``
     - 12-bit address, 32-bit data
     - slave
     - AXI4-Lite, no bursts, ``prot`` ignored, ``wstrb`` must be all ones for a write to take effect
   * - ``o_irq``
     - 1
     - out
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

The TUSER fields must be the same on every beat of a packet. The block samples them on the first beat.

The block is delivered as RTL, so the flops that drive and take its ports hang on the same balanced
clock tree as the block's own flops, within a skew of 50 ps. Port timing is budgeted at 1,000 ps
outside the block on every input and every output, route included, within the 2,604 ps cycle, and
counted from the common clock edge. Inputs may change at that edge at the earliest, and outputs are
held until it. ``o_syn_tready``, the AXI4-Lite ready and valid outputs, ``o_frm_tvalid`` and ``o_irq`` depend
combinationally on ``i_rst_n``, so that nothing is accepted or offered during reset.

Lattice
-------

Plaquettes sit at corner coordinates (i, j) with 0 <= i, j <= d, and data qubits at (r, c) with
0 <= r, c < d. Plaquette (i, j) touches the data qubits (i-1, j-1), (i-1, j), (i, j-1) and (i, j) that
exist. X plaquettes have i + j even and exist for 0 <= i <= d and 1 <= j <= d-1. Z plaquettes have
i + j odd and exist for 1 <= i <= d-1 and 0 <= j <= d. Each type has (d^2 - 1)/2 plaquettes. A
plaquette is indexed as (i, jj) with jj = j >> 1, which is also its bit position i * 8 + jj in a
packet. Data qubit (r, c) is bit r * 16 + c.

An X plaquette detects Z errors, so corrections found on the X graph are Z frame bits, and corrections
found on the Z graph are X frame bits. Logical Z is Z on data row 0 and logical X is X on data
column 0.

The decoding graph of one type has a node per plaquette and window round (t, i, jj) and one virtual
boundary node. Every node has six edge directions, always taken in this order:

.. list-table::
   :header-rows: 1

   * - Order
     - Direction
     - Edge
   * - 0
     - up
     - time edge to (t+1, i, jj)
   * - 1
     - down
     - time edge to (t-1, i, jj)
   * - 2
     - (+1,+1)
     - data qubit (i, j), neighbour (i+1, j+1)
   * - 3
     - (+1,-1)
     - data qubit (i, j-1), neighbour (i+1, j-1)
   * - 4
     - (-1,+1)
     - data qubit (i-1, j), neighbour (i-1, j+1)
   * - 5
     - (-1,-1)
     - data qubit (i-1, j-1), neighbour (i-1, j-1)

A diagonal exists when its data qubit exists. It is a boundary edge when its neighbour plaquette does
not exist. Up from the last round of a window with an open top is a boundary edge. Down from round 0
exists only in a window with an open bottom and is then a boundary edge. Single-round windows have no
time edges.

Syndrome packets
----------------

A packet carries one round of one patch and is exactly 8 beats.

.. list-table::
   :header-rows: 1

   * - Beat
     - Content
   * - 0, 1
     - X plaquette outcomes, bit i * 8 + jj of the 128-bit field
   * - 2, 3
     - Z plaquette outcomes, same indexing
   * - 4 to 7
     - erasure flags, bit r * 16 + c of the 256-bit field

Bits of plaquettes or qubits that do not exist at the patch's distance are ignored. Set bits among them
are added to the outside-bits counter, at the distance in force when the round leaves the round buffer.
Reference rounds count, dropped packets do not. An erasure flag of round t marks data qubit (r, c) as erased in
round t for both types. When a round's outcomes become the previous outcomes (Streams and round order),
those of plaquettes that do not exist at the distance in force when the round leaves the round buffer
are stored as 0.

Streams and round order
-----------------------

Each patch has a stream state, open or closed. A patch's stream is closed after reset, after a packet
with the final flag has been accepted, and while the patch is disabled. A packet that arrives while its
patch's stream is closed opens the stream and is its reference round. Its outcomes are stored as the
previous outcomes, it produces no detection events and its erasure flags are ignored. Window rounds
count from the packet after the reference. A reference that carries the final flag opens and closes
its stream at once, so no window of that stream closes and no update packet is sent for it.

Prepared start
    The host can start a stream on qubits that it has just prepared, whose outcomes of one type are
    known, by arming a start basis in PATCH_CFG (X or Z). The basis comes into force like any other
    PATCH_CFG field, at a window close or at once on a patch with no open stream, and stays armed
    until a stream start that the host causes takes it. These starts are the first packet after an
    enable, the first packet after a final round and the reference of the stream after a distance
    change. A start after a resynchronisation takes no basis and leaves an armed basis armed, and a
    mode change keeps the stream. The first packet after a distance-change flush that shows a gap
    counts as a start after a resynchronisation, because rounds were lost after the host prepared the
    qubits. It is still the reference of the new stream at the new distance. The start that takes the
    basis clears it in the configuration in force, so that a later read-modify-write of PATCH_CFG
    cannot arm it again for qubits that were not prepared again.

    The basis is judged once, with the reference, from the configuration in force when the reference
    is judged. For the prepared type (Z plaquettes for basis Z, X plaquettes for basis X) the
    reference is all zero outcomes in place of the first packet's, and the first packet's erasure
    flags become erasures of window round 0 of that type only. Its first window has a closed bottom.
    The other type keeps the measured reference, ignores the first packet's erasure flags and keeps
    the open bottom. The first packet is still the reference round of both types, so round numbers do
    not change. With basis X the X plaquettes' first outcomes are known in the same way.

While the stream is open the block expects round e = last accepted round + 1 (16-bit, modulo). Let
diff = (round - e) modulo 2^16.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Reported
   * - diff = 0
     - accepted
     - none
   * - 1 <= diff < 2^15 (a gap)
     - accepted, the patch resynchronises and this packet is the reference of a new stream
     - lost-rounds counter += diff, ``IRQ_LOST_ROUNDS``
   * - diff >= 2^15 (late or duplicate)
     - dropped
     - dropped-packet counter, ``IRQ_DROPPED_PACKET``
   * - not 8 beats, or the patch is disabled
     - dropped
     - dropped-packet counter, ``IRQ_DROPPED_PACKET``

A dropped packet changes no state besides the counters. It counts no lost rounds, even when its round
number shows a gap and wherever the block drops it. A packet longer than 8 beats is consumed up to its
TLAST. When a patch is disabled, rounds of it that still wait in the round buffer are dropped and
counted, even if the patch is enabled again before they are reached, because their reference is gone.

While a change of enable, distance, mode or start basis is pending for a patch, a round of that patch leaves the
round buffer only after the window manager has taken the patch's previous round. The round is then
judged under the configuration in force after the close that the previous round makes, and rounds of
other patches pass it meanwhile. When that close is the flush window of a disable, the held round is
dropped and counted as a dropped packet, none of its detection events or outside bits are counted
whatever the timing of a later enable, and the first packet of the patch after the enable opens a new
stream. When the close is the flush window of a distance change, the held round is the reference of the
new stream. The hold acts on a change that is pending in cycle L, in which the round's first beat
would leave the round buffer. A write with H <= L - 4 is pending in time, and a write with H = L - 3
also when the weight unit is awake. A later write finds the round already past the round buffer. Such
a round of a disabled patch is dropped and counted by the window manager after its detection events
and outside bits have been counted, and a later enable still comes into force only after that drop.

Let T2 be the cycle of the TLAST handshake of the round. L is T2 + 1 when the round finds the round
buffer empty and the compressor done with every earlier round. When the round follows, back to back,
a packet that meets the conditions of the second item under Writes near a close (its first beat in the
cycle after that packet's TLAST, so T2 = T + 8), L is T2 + 2, because the compressor wakes from idle
for the earlier packet and takes its first beat a cycle late, which delays every later beat by one.
Otherwise L can be later by the compressor's work on earlier rounds. A write that is in time for
L = T2 + 1 is then in time too, and for a later write it is free whether the round is held.

A close takes a pending PATCH_CFG write that changes the enable, distance or mode only when at most
one round of the patch after the closing round has left the round buffer. Otherwise the write stays
pending and a later close of the patch takes it, and the patch's rounds are held meanwhile as above.
This can happen only when the close comes late (the third item under Writes near a close) and the
write comes after two rounds of the patch have left the round buffer, inside the interval in which
the order is free.

A round that arrives with the first flag of a new stream while the window manager still holds the old
stream open is handled as a gap. After a distance-change flush the patch's stream stays open for the
round order, so its next packet is checked against the old stream's next round. A gap there counts lost
rounds with ``IRQ_LOST_ROUNDS`` as any gap and the packet becomes the reference of the new stream
without a discard packet. It takes no start basis (Prepared start). A late or duplicate packet is
dropped. Detection events of a round are its outcomes XOR the previous outcomes of the same patch,
after which the outcomes become the previous outcomes.

Backpressure
    ``o_syn_tready`` is low while the round buffer (16 packets) is full and during reset. It may also be
    low for one cycle while the ingress wakes from idle. A packet needs a free slot to start, even one
    that will be dropped. Nothing is dropped inside the block because of backpressure. The hold under
    Streams and round order costs throughput only while a change of enable, distance, mode or start
    basis is pending. A held round leaves at the earliest in the cycle after the window manager takes
    the previous round of its patch, 7 cycles later than it could have when the two rounds come back
    to back, and its slot stays in use meanwhile.

Windows
-------

Windowed mode
    Window k of a stream covers window rounds kd to kd + 2d - 1 and closes when round kd + 2d - 1 has
    been received. Rounds 0 to d-1 of the window are its commit region, the rest its buffer region. The
    top is open. The first window of a stream has an open bottom, later windows a closed bottom. The
    open bottom lets a measurement error in the reference round be matched downwards instead of across
    the lattice. The first window of a prepared type has a closed bottom (see Prepared start), also
    when it is a flush window.

Commit
    After decoding, every correction on a space edge in rounds 0 to C-1 is committed to the frame, and
    every correction on a time edge from round C-1 to round C toggles the plaquette's bit in the cut
    bitmap of that patch and type. Other corrections are dropped.

Next window
    Window k + 1 starts at window round kd + d. Its round-0 defects are the stored detection events of
    that round XOR the cut bitmap. Events of the buffer region are never altered, so they carry into
    the next window unchanged.

Flush window
    A final round closes a flush window at once. It covers every round that no earlier window
    committed (at most 2d), commits all of them, and has a closed top. A pending change of distance,
    single-round mode or enable turns the next window that closes into a flush window decoded with the
    old configuration and with an open top. After a mode change the committed crossings of its open top
    go into the cut bitmap and the stream goes on with a new window sequence at the next round. After a
    distance change or a disable they are dropped, and the next round that arrives is the reference of
    a new stream. When the window that a pending change would turn into a flush window is closed by a
    final round, the final round decides. The window has a closed top and is decoded with the old
    configuration, and the change takes effect when it closes.

Single-round mode
    Every round is a window of one round with no time edges, a closed top and a closed bottom. It
    commits everything. The cut bitmap is merged into its round 0 and then cleared. A pending
    structural change turns the next single-round window into a flush window with a closed top.

Window sequence
    Each patch numbers its windows with an 8-bit sequence number that counts every window closed and
    every discard from reset on. The X and Z windows of one close share the number.

Order
    Windows of one patch and type commit in close order. A lane starts window k + 1 of a patch only
    after window k of that patch has committed in that lane. Windows of other patches may pass a
    blocked one. The X and Z lanes are independent, so the order between X and Z update packets is free.

Decoding
--------

A window's graph is decoded by union-find with weighted growth. The model and the lane follow these
rules exactly, and the corrections must match bit for bit.

Weights
    Every edge has a 3-bit weight from the patch's weight table for that type (1 to 7, reset value 2).
    Space edges take the weight of their data qubit, time edges (including boundary time edges) the
    weight of their plaquette. An erased data qubit's space edge in that round has weight 0.

Load
    Each defect becomes a cluster of one node with odd parity and is appended to the frontier F(0) in
    ascending (t, i, jj) order. Erased edges are then fused in ascending (t, r, c) order as described
    under Fuse. In round 0 of the first window of a prepared type the erased edges are those of the
    reference's erasure flags and of round 0's own, each edge once. The two ends of the edge of data qubit (r, c) are taken as the plaquette on row i = r
    first and the one on row i = r + 1 second. Nodes that they reach for the first time are appended
    to F(0) in that order.

Grow
    A growth step takes F(k) in order. A node whose cluster is odd and has no boundary contact adds one
    unit to each of its edges that is not full. An edge is full when its growth equals its weight, so an
    edge with weight 0 is full at once. The increment that makes an edge full records (node, direction)
    for fusion, in direction order. A node with no edge left to grow leaves the frontier. Every other
    node, active or not, goes to F(k + 1) in order. Cluster activity is taken at the start of the step.

Fuse
    After the growth pass the recorded edges are taken in order. If the two ends have different roots
    they are united. The boundary node always stays a root. Otherwise the larger cluster's root wins and
    equal sizes go to the lower node address. Parity is XORed and boundary contact ORed. The edge becomes
    a tree edge. A node that joins a cluster for the first time is appended to F(k + 1) after the nodes
    that stayed. Grow and fuse repeat until no cluster is odd without boundary contact.

Peel
    The tree edges form a forest rooted at the boundary node and at one node of every other cluster. An
    edge is in the correction when the part of its tree below it (away from the root) holds an odd number
    of defects.

Predecoder
    The predecoder runs when the job's predecoder enable is set and the patch's table weights for the
    lane's type are all equal over the space and time edges that exist at the window's distance. The
    time weights count in single-round mode too, although those windows have no time edges. Otherwise every
    defect of the window is escalated, because the isolation argument counts hops and holds for equal
    weights only. With equal weights every edge is equally heavy, so the lightest edge of a node is its
    first edge in direction order.

    Hop distance is ``|dt| + max(|di|, |dj|)`` on plaquette coordinates (t, i, j), and R is the patch's
    isolation radius, (d-1)/2 when the register holds 0. The boundary distance b(c) of a defect c is
    the least number of edges from c to the boundary node. It is the least of min(j, d-j) for an X
    plaquette or min(i, d-i) for a Z plaquette, W - t when the top of a window of W rounds is open,
    and t + 1 when the bottom is open. Single-round windows take the space term only.

    A pair or single is in reach of another defect c of the window when hop(c, m) <= b(c) + 1 for one
    of its defects m. With equal weights the engine grows the cluster of c one hop at a time until it
    touches the boundary after b(c) hops, so only a defect in reach can merge with the cluster that
    the engine grows around the pair or single. Every other defect counts, whether it is resolved or
    escalated.

    The predecoder's horizon is max(R, (d-1)/2) rounds, because b(c) + 1 is at most (d-1)/2 + 1. An
    erasure is near a defect of round t when it falls in rounds t - horizon - 1 to t + horizon + 1.
    An erased edge is fused at load, so a cluster crosses it at no cost and the reach argument above
    does not hold near it. Only the erasures of the lane's own type count, so the reference's erasures
    of a prepared start are near for the prepared type only. A cluster that starts on an erasure more than horizon + 1 rounds away
    touches its own boundary before it can reach the defect.

    The defects are taken in load order. A defect a and a defect b joined by one edge are resolved as
    a pair when no other defect lies within R hops of either, no erasure is near either, and the pair
    is in reach of no other defect. A defect that has no other defect within R hops, no erasure near
    it and is in reach of no other defect is resolved as a single to its first boundary edge in
    direction order. Such a defect with no boundary edge (b(c) > 1) is escalated. The open top and
    the open bottom count as boundary edges. Every other defect is escalated to the engine in load
    order.

    When the predecoder takes a defect of round t it holds that defect and every earlier defect of rounds
    t - horizon - 1 to t in 32 entries. A window in which these number more than 32 at any defect has every defect
    escalated.

    A resolved pair or single takes the engine's region filter. A space edge in rounds 0 to C-1 toggles
    the frame, and an up edge from round C-1 toggles the cut bitmap. A pair joined by a time edge is
    recorded as the up edge of its lower defect. Every other edge is dropped.

    The update packet of a window carries the engine's toggles first and the predecoder's after them,
    and the cut toggles of both precede the lane's done. A window whose defects are all resolved, or
    that has none with the predecoder running, is committed without the engine. A failed window commits
    none of the predecoder's corrections.

Node addresses are (t, i, jj) as a 12-bit number t * 128 + i * 8 + jj. The boundary node is larger than
every node.

Overrun
    A lane whose budget runs out, or whose internal list overflows, before its commit starts stops
    growing, commits nothing and reports the window failed. The window manager then writes into the cut
    bitmap the incoming cut XOR every defect of the window's commit region, per plaquette, so the next
    window sees the net syndrome of the lost region at its round 0. If the previous window of the same
    patch and type in the same stream also failed, the patch resynchronises instead, so that an
    overload cannot pass from window to window. A window of an earlier stream does not count.

Budget
    A window's cycle count starts when the lane's growth engine takes it and advances in every cycle in
    which the lane works on the window. The count stops when commit starts, so a commit is never cut
    short. A window that is committed without the engine has no budget and cannot overrun.

    The peel and clear that follow the count take 2 to 5 cycles for every entry of the window's
    touched list (the nodes its growth reached) and up to 11 cycles more, and the next window of the
    lane waits for them. They are charged in advance to the windows behind. The charged count is the
    count plus 45/16 cycles per touched entry, rounded down, with the touched-list length of the
    window's last counted cycle. Most windows take about 3 cycles per entry. A window whose peel and
    clear take longer than its charge delays the windows behind by the difference. That can make
    them late, and it lowers the own limit L0 of a window behind that needs more than B.

    The limit leaves every window waiting behind the engine enough time for its own deadline. A
    window waits in its lane from the cycle in which the window manager lists its close, which is
    the cycle after the close is taken (see Writes near a close) and so after its closing round has
    passed the round buffer and the defect compressor, until its commit starts in that lane,
    wherever it is held meanwhile (the window manager's job list, the predecoder or the commit
    merge). Its commit starts when its header enters the lane's commit queue. Windows can leave out
    of close order, and each takes only its own stamp with it. The stamp of a window is its close
    (the cycle of its closing TLAST handshake), however late it is listed. A discard never waits,
    because it takes no engine time.

    With C the close of the window in the engine, A its age (from C to the engine's start), B the
    lane's budget register, D the deadline register and S1 to Sq the stamps of the first q other
    waiting windows in close order, where q is at most 7, the window has two limits. The count alone
    is held to its own deadline,

    ``L0 = max(B, D - A - 80)``

    and, while at least one other window waits (q >= 1), the charged count is held to

    ``L = max(B, D - A - 80 + min(S1 - C - B, S2 - C - 2B, ..., Sq - C - qB))``

    The k-th term is the latest charged count at which the first k windows behind can each still
    take B charged cycles and meet their own deadlines. The peel and clear only delay the windows
    behind, so a window alone is held to L0 with its count alone, and its charge never makes it
    fail. Windows that close later leave it more time than windows that closed with it. Windows
    behind the seventh are not counted. L is held at 65,535 and never falls below B, and L0 never
    falls below B.

    The waiting windows are taken in close order whatever order they are listed in, and windows
    with equal stamps in the order in which they were listed. A window can be listed before one
    that closed earlier, because a round held under Streams and round order can be passed by a
    round of another patch.

    B and D are read in the cycle of the engine's start and held until the window ends. A BUDGET_X,
    BUDGET_Z or DEADLINE write is used from cycle H + 2, H being the cycle of the later of its AW and W
    handshakes, so it reaches the windows whose engine start comes in that cycle or later.

    The first limits are taken 4 cycles after the engine's start, and then in every cycle after a
    cycle in which the count moved. The limits compared in a cycle count the list changes made up
    to 4 cycles earlier. The window overruns in the cycle after its count passes L0 or its charged
    count passes L, and a limit that falls while the count stands still is compared when the count
    moves again. A window that is listed after the count of the window ahead has stopped does not
    shorten that window.

    Stamps are 32 bits. The limits equal the formulas as long as every window's commit starts
    less than 2^32 cycles after its close, however late the window is listed. This is the only
    limit of the stamps. Past it, L0 and L still lie between B and 65,535 and every window still
    waits until its commit starts, but the windows that wait beside one past the limit may be taken
    out of close order. The limits follow the formulas again once the lane has no window waiting.

Failures under backpressure
    A window that the model corrects can still fail by overrun when windows wait behind it, for
    example while egress stalls hold their commits. A testbench can bound the limit from the ports.
    For a cycle t, take the lane's other windows, discards left out, whose closing TLAST handshake
    came at or before t and whose update packet's TLAST handshake had not come by t. Let T1 to Tq be
    their closing TLAST cycles from the oldest, and L(t) the formula of L above with Tk in place of
    Sk and every such window counted, not only seven, taken only at cycles with q >= 1. The ports
    see every window close no later and commit no earlier than the limit does, and a further term
    only lowers the formula, so L(t - 5) is never above the design's L at t within the limit of
    the stamps under Budget. A correctable window may therefore fail only when its final count is
    larger than L0, or its final charged count is larger than the least L(t) over the cycles from 5
    before its engine start to the TLAST handshake of its own update packet.

    The count, the touched list and the engine's start are not seen at the ports. A testbench reads
    them from the power and deadline controller's lane inputs: the job start, the close time of the
    started window, the run flag (one counted cycle each) and the touched-list length
    (``i_job_start``, ``i_job_close_time``, ``i_budget_run`` and ``i_touched``).

Resynchronisation
-----------------

A gap, a ring overflow and a second failed window in a row resynchronise a patch. Windows already
closed still commit, each with the cut that the window before it leaves. Only the cut that the last
of them leaves is dropped, so the new stream starts with an empty cut. What a failed window among
them leaves in the cut is free, because its failure has already flagged the frame invalid. The
rounds that are in no closed window are
discarded, and each lane sends one update packet with status discarded for them, whose first round is
the first discarded round. The packet is sent also when no round is left to discard (its first round
is then the next round), unless the patch's stream was already closed. The frame of the patch is
flagged invalid. After a gap, the packet that showed the gap is the reference of the new stream. After
a ring overflow, the round that did not fit is the reference. After a second failed window, the first
round that reaches the window manager after the failure is the reference.

A discard is no window close for the pending state. Pending weight updates keep their slots until the
patch's next window close, and a pending change of enable, distance or mode stays pending while the
new stream is open, because the patch keeps an open stream through the resynchronisation.

Each patch holds at most 512 detection events of each type, from the first round of its oldest
window that the lane of that type has not committed, and 256 erasure flags, from the first round of
its oldest window that either lane has not committed. A round whose detection event or erasure flag
finds its ring full overflows it.

After a second failed window, a window of the patch whose closing round has reached the window
manager but whose close has not been taken when the failure comes is not closed, and its rounds are
discarded with the rest. A round of the patch is placed by T2, the cycle of its TLAST handshake,
against F, the cycle of the header handshake of the failed update packet (the earlier one when both
lanes fail a second time).

- A round with T2 >= F - 9 has not reached the window manager when the failure comes, unless the
  window manager is still folding an earlier failed window of that lane, which delays the failure.
- A round with T2 <= F - 18 has reached it when the round found the round buffer empty, the
  compressor and the window manager done with every earlier round and room in the job list, and
  ``o_frm_tvalid`` was low in the three cycles before F.
- Otherwise the order is free.

Frame update packets
--------------------

An update packet is one header word followed by one toggle word per data qubit whose frame bit toggles
in that window. A data qubit that is corrected twice in one window does not toggle. The order of the
toggle words is free. TLAST marks the last word, which is the header when there are no toggles.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - header
     - [15:0]
     - first committed round (stream round number of window round 0)
   * -
     - [23:16]
     - window sequence number
   * -
     - [25:24]
     - patch
   * -
     - [26]
     - type of the lane: 0 for X plaquettes (Z frame bits), 1 for Z plaquettes (X frame bits)
   * -
     - [28:27]
     - status: 0 ok, 1 failed, 2 discarded
   * -
     - [29]
     - flush window
   * -
     - [30]
     - 0
   * -
     - [31]
     - 1, marks a header
   * - toggle
     - [7:0]
     - data qubit r * 16 + c
   * -
     - [30:8]
     - 0
   * -
     - [31]
     - 0

Update packets of the two lanes are interleaved at packet boundaries only.

Latency runs from the handshake of the TLAST beat of a window's closing round to the handshake of the
window's TLAST word. A latency over the deadline register, as it stands in the cycle of that TLAST
handshake, counts a late window and the window still commits. Latencies are taken from 32-bit
stamps, so a latency of 2^32 cycles or more is counted modulo 2^32.

Host registers
--------------

Every register is 32 bits and address bits [1:0] are ignored. Reads of unmapped addresses return 0 with
SLVERR, and writes to them get SLVERR and change nothing. Writes to read-only registers and reads of
write-only registers get OKAY, change nothing and read 0. A write to a mapped register with a strobe
other than all ones gets OKAY and changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x524B5343
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - STATUS
     - RO, W1C
     - [0] ready (lanes scrubbed), [8] weight error (sticky, write 1 to clear)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [0] dropped packet, [1] lost rounds, [2] ring overflow, [3] overrun, [4] failed window, [5] late
       window, [6] weight error, [7] logical response ready
   * - 0x014
     - IRQ_ENABLE
     - RW
     - same bits, reset 0
   * - 0x018, 0x01C
     - BUDGET_X, BUDGET_Z
     - RW
     - [15:0] cycle budget of the lane, reset 200
   * - 0x020
     - DEADLINE
     - RW
     - [15:0] latency deadline in cycles, reset 1440
   * - 0x024
     - FRAME_CLEAR
     - WO
     - [3:0] one bit per patch: clears its frame bits, logical history and invalid flag
   * - 0x028
     - STATS_CLEAR
     - WO
     - [0] clears every counter and histogram bin
   * - 0x030
     - WEIGHT_CMD
     - WO
     - [2:0] weight 1 to 7, [15:8] location (r * 16 + c for a space edge, i * 8 + jj for a time edge,
       whose bit 15 is ignored), [16] 0 space 1 time, [17] type (0 X, 1 Z), [21:20] patch. SLVERR
       when the weight is 0 or the patch's pending buffer is full.
   * - 0x040 + 4p
     - PATCH_CFG
     - RW
     - [0] enable, [1] single-round mode, [2] predecoder enable, [7:4] distance (odd, 3 to 15), [11:8]
       isolation radius (0 for (d-1)/2), [13:12] start basis (0 none, 1 X, 2 Z). Reads return the
       last value written, with the basis cleared once a stream start has taken it (see
       Configuration and weights). Reset: disabled, d = 3, basis none. SLVERR for an even distance,
       one outside 3 to 15, or a basis of 3.
   * - 0x050 + 4p
     - PATCH_ACTIVE
     - RO
     - the configuration in force, same fields
   * - 0x060
     - LOGICAL_REQ
     - WO
     - [1:0] patch, [2] basis (0 Z, 1 X), [3] raw outcome, [31:16] round of the raw outcome. SLVERR
       while a request is outstanding.
   * - 0x064
     - LOGICAL_RESP
     - RO
     - [0] valid, [1] result, [2] invalid, [3] expired, [4] busy (request outstanding). Bits [3:0]
       read 0 while busy is 1
   * - 0x070
     - FRAME_ADDR
     - RW
     - [1:0] patch, [2] frame (0 X frame bits, 1 Z frame bits), [5:3] word. Reset 0
   * - 0x074
     - FRAME_DATA
     - RO
     - bit b is the frame bit of data qubit word * 32 + b (r * 16 + c) of the patch and frame that
       FRAME_ADDR names. Qubits with r or c of 15 read 0
   * - 0x100 to 0x138
     - counters
     - RO
     - saturating 32-bit: defects X, defects Z, escalations X, escalations Z, overruns, failed windows,
       lost rounds, dropped packets, ring overflows, late windows, committed windows, engine-enabled
       cycles X, engine-enabled cycles Z, total cycles, outside bits (see Counters)
   * - 0x180 to 0x1BC
     - HIST
     - RO
     - 16 latency bins of 128 cycles, the last bin holds every latency of 1,920 cycles or more

The host block decodes a write in the cycle after the later of its AW and W handshakes, because only
one write is in flight at a time. Below, H is the cycle of that later handshake. A read whose AR
handshake is in cycle A takes its value in cycle A + 1, and its data is valid from cycle A + 2. A
FRAME_DATA read also takes its value in cycle A + 1, but its data is valid from cycle A + 3, because
the frame bits are registered in the frame before they reach the host block. The next AR handshake
comes at the earliest in the cycle after the R handshake.

The write response is valid from the cycle given below. The AW and W handshakes of the next write
come at the earliest in the cycle after the B handshake, so the H values of two writes are at least 3
cycles apart.

.. list-table::
   :header-rows: 1

   * - Write
     - ``o_axil_bvalid`` from cycle
   * - WEIGHT_CMD with a weight of 1 to 7, PATCH_CFG with a valid distance and start basis
     - H + 4, or H + 5 when the weight unit wakes from idle
   * - FRAME_CLEAR, LOGICAL_REQ that is taken
     - H + 3
   * - every other write, and every write with a strobe other than all ones
     - H + 2

IRQ_STATUS, IRQ_ENABLE, STATUS, BUDGET_X, BUDGET_Z, DEADLINE and FRAME_ADDR change at the end of
cycle H + 1. A read of the same register returns the new value when its AR handshake is in cycle
H + 1 or later and the old value when it is in cycle H or earlier, and a FRAME_DATA read uses the
new FRAME_ADDR under the same rule. A PATCH_CFG write is taken by the weight unit as described under
Writes near a close, so a PATCH_CFG read returns the old value when its AR handshake is in cycle
H + 1 or earlier and the new value from H + 3. For H + 2 the order is free.

PATCH_ACTIVE changes at the end of the cycle in which a configuration comes into force, so a read
returns the new configuration when its AR handshake is in that cycle or later. On a patch with no
open stream a PATCH_CFG write comes into force in the cycle after the weight unit takes it. A
PATCH_ACTIVE read then returns the old configuration when its AR handshake is in cycle H + 2 or
earlier and the new one from H + 4, and for H + 3 the order is free. At a window close every pending
field comes into force in the cycle in which the close is taken (see Writes near a close), also when
the window is the flush window of a change of enable, distance or mode and is decoded with the old
configuration. A read returns the old configuration when its AR handshake is in cycle T + 14 or
earlier, and the new one when it is at or after the handshake of the first word of either update
packet of that window. When the closing packet meets the conditions of the second item under Writes
near a close, a read returns the new configuration from T + 17, and for T + 15 and T + 16 the order
is free. Otherwise the order is free from T + 15 up to that first word.

Statistics clear
~~~~~~~~~~~~~~~~

A STATS_CLEAR write with bit 0 set zeroes every counter and histogram bin at the end of cycle H + 1.
An event is counted when it reaches the counters in cycle H + 2 or later. A read of total cycles
whose AR handshake is in cycle A >= H + 1 therefore returns A - H - 1, and the engine-enabled counters hold
the enabled cycles from H + 1 on.

Every other event is placed by the port handshake that leads to it, in cycle T. Where the delay
inside the block varies, a later handshake F bounds it, because the event always reaches the
counters before F. Between the two bounds the order is free.

.. list-table::
   :header-rows: 1

   * - Counter
     - Handshake in cycle T
     - Counted when
     - Lost when
   * - committed windows, failed windows, late windows, histogram bin
     - TLAST of the update packet
     - T >= H
     - T <= H - 1
   * - lost rounds
     - TLAST of the packet that shows the gap
     - T >= H - 14
     - F <= H + 1, F as for outside bits
   * - dropped packets, dropped at the write side
     - TLAST of the dropped packet
     - T >= H
     - T <= H - 1, or T <= H - 18 when drops meet (below)
   * - dropped packets, rounds of a disabled patch dropped at the read side
     - TLAST of the packet
     - T >= H - 1
     - no bound at the ports
   * - outside bits
     - TLAST of the packet
     - T >= H - 4
     - F <= H + 1, F the header handshake of an update packet of a window that this packet or a
       later one closes
   * - defects X, Z
     - TLAST of the packet
     - T >= H - 6
     - F <= H + 1, F as for outside bits
   * - escalations X, Z
     - TLAST of the packet that closes the window
     - T >= H - 15
     - F <= H + 1, F the header handshake of the lane's update packet of the window
   * - overruns
     - TLAST of the packet that closes the window
     - T >= H - 15
     - F <= H + 1, F the header handshake of the lane's failed update packet of the window
   * - ring overflows
     - TLAST of the packet whose round did not fit
     - T >= H - 6
     - F <= H + 1, F the header handshake of either discard packet that follows

Rounds pass the round buffer, the compressor and the window manager in order, so a window that a
later packet closes cannot send its header before the events of an earlier packet are counted. The
only exception is a round held under Streams and round order, which rounds of other patches pass, so
for its events F is taken from windows of its own patch. Drops that meet in one cycle are counted one
per cycle. A write-side drop can therefore be counted up to 17 cycles late while rounds of a disabled
patch are dropped at the read side.

An event that has an interrupt bit (dropped packet, lost rounds, ring overflow, overrun, failed
window, late window) reaches the counters in the cycle before its IRQ_STATUS bit is set. It is
counted exactly when that bit is set in cycle H + 3 or later. When the bit alone is enabled and was
clear, ``o_irq`` rises in the same cycle.

A counter or HIST read whose AR handshake is in cycle A returns exactly the events that a
STATS_CLEAR with H = A - 1 would lose. The table above therefore bounds the read with A - 1 in place
of H. The events under "Lost when" are included and those under "Counted when" are not.

Interrupt status
~~~~~~~~~~~~~~~~

A write of 1 to an IRQ_STATUS bit or to STATUS weight error clears the bit at the end of cycle H + 1.
An event that sets the bit in cycle H + 2 or later leaves it set. The events that have a counter set
their bit in the cycle after they reach the counters, so a clear keeps exactly the events that a
STATS_CLEAR with H - 1 would count, and the table under Statistics clear gives their port bounds with
H - 1 in place of H. A bit set in cycle S is returned by a read that takes its value in cycle S or
later. ``IRQ_LOGICAL_DONE`` is set from the cycle given under Logical request.

A refused WEIGHT_CMD sets STATUS weight error and ``IRQ_WEIGHT_ERROR`` in the cycle in which
``o_axil_bvalid`` rises with its SLVERR. Because only one write is in flight, a STATUS write always
comes after the weight error that it can clear.

Frame clear
~~~~~~~~~~~

A FRAME_CLEAR write clears the patches it names at the end of cycle H + 2. An update packet whose
TLAST handshake is in cycle T is applied at the end of cycle T + 1, whole, and a clear in the same
cycle acts after it. The header handshake plays no part.

.. list-table::
   :header-rows: 1

   * - Update packet of a cleared patch
     - Frame bits, logical history and invalid flag after the clear
   * - T <= H + 1
     - cleared. The packet's toggles and history are gone, and a failed or discarded status leaves
       the invalid flag clear
   * - T >= H + 2
     - applied after the clear. The packet's toggles and history are in the frame, and a failed or
       discarded status sets the invalid flag

The committed-through round is not cleared, so a waiting logical request still completes. When the
packet in cycle T completes a waiting logical request, the result and the invalid flag are taken
after the clear when H <= T - 1 and before it when H >= T.

A FRAME_DATA read whose AR handshake is in cycle A returns the frame bits as they stand after the
clears and update packets applied at the end of cycle A or earlier, although its data is valid only
from cycle A + 3 (see Host registers). It returns the cleared bits when A >= H + 2 and the bits
before the clear when A <= H + 1. It includes the toggles of the update packet in cycle T when
A >= T + 1 and leaves them out when A <= T.

Logical request
~~~~~~~~~~~~~~~

The frame takes a LOGICAL_REQ write in cycle H + 2 and answers it once the lane has committed the
named round. Let t be the cycle of the TLAST handshake of the update packet that completes the named
round, and k = H - t.

.. list-table::
   :header-rows: 1

   * - Request
     - Result
     - LOGICAL_RESP valid, ``IRQ_LOGICAL_DONE`` set from cycle
   * - k <= -1
     - with the packet's toggles, because the request waits for it
     - t + 4
   * - k >= 0
     - with the packet's toggles
     - H + 5

A LOGICAL_RESP read whose AR handshake is in the cycle before the one in the table, or later,
returns the response. An earlier read from cycle H + 1 on returns busy, with bits [3:0] at 0.

The response is taken from the logical history, the committed-through round and the invalid flag as
they stand after the update packets whose TLAST handshake is in cycle max(H + 1, t) or earlier. No
later update packet changes it, and a FRAME_CLEAR written after a request with t <= H + 1 acts after
the response has been taken.

A LOGICAL_REQ is taken when its H is V - 1 or later, V being the cycle from which the previous
request's response is valid as given in the table. With H at V - 2 or earlier it gets SLVERR and
changes nothing.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - defects X, Z
     - detection events leaving the compressor. A packet that shows a gap produces none, also when
       it is the reference after a distance-change flush. Otherwise a reference round that the block
       marks itself (the round after a distance-change flush) produces events that are counted
       although they are never decoded. They are its measured outcomes XOR the previous outcomes,
       also when the round is a prepared reference whose stored outcomes of the prepared type are
       zero.
   * - escalations X, Z
     - defects passed to the engine of that lane
   * - overruns
     - windows that a lane ended by overrun, per lane
   * - committed windows
     - update packets with status ok
   * - failed windows
     - update packets with status failed or discarded
   * - late windows, histogram
     - update packets with status ok or failed, by their latency. A discard has no closing round and
       takes no latency sample.
   * - lost rounds
     - the sum of the gap sizes of accepted packets
   * - dropped packets
     - packets dropped at the write side and rounds dropped at the read side of the round buffer
   * - engine-enabled cycles X, Z
     - cycles in which the clock enable of the lane's growth engine and tracker is high
   * - total cycles
     - every cycle after reset
   * - outside bits
     - set bits outside the lattice, as stated under Syndrome packets

Configuration and weights
-------------------------

A PATCH_CFG or WEIGHT_CMD write lands in the patch's pending state. Weight updates take a slot in a
16-entry pending buffer per patch. When the patch's next window closes, its pending entries are sealed
to that window, and each lane applies its entries before decoding that window. A sealed entry keeps its
slot until the lane of its type takes the window, which is always before the header handshake of that
lane's update packet of the window. A WEIGHT_CMD that finds all 16 slots in use gets SLVERR, so a write
with H before that handshake can be refused and one with H at or after it finds the slot free. The
predecoder enable and radius also take effect from that window. A pending change of enable, distance or
mode takes effect after that window, which is decoded with the old configuration (see Flush window). A
write taken in the same cycle as the close belongs to the next window. Other patches never see the
change.

Writes near a close
    A write is placed by two port events. T is the cycle of the TLAST handshake of the packet that
    closes the window, and H is the cycle of the later of the write's AW and W handshakes. The closing
    round reaches the compressor 5 cycles after T, and when it has no detection event or erasure its
    end reaches the window manager 14 cycles after T. The close is taken in the next cycle, one cycle
    later when the window manager wakes from idle and one more when the weight unit does. The write is
    taken 2 cycles after H, or 3 when the weight unit wakes from idle.

    - A write with H <= T + 11 belongs to the closing window.
    - When the closing packet finds the round buffer empty, the compressor and the window manager done
      with every earlier round and room in the job list, and the round has no detection event and no
      erasure flag, a write with H >= T + 14 belongs to the next window. For H = T + 12 and T + 13 the
      order is free.
    - The close comes later while the closing packet waits in the round buffer behind other packets,
      while the compressor passes on the round's detection events and erasures, and while the job list
      is full. The order is free for every write from H = T + 12 until the close is taken. A change
      of enable, distance or mode that comes after two rounds of the patch behind the closing one
      have left the round buffer belongs to a later window (Streams and round order).
    - A write with H after the handshake of the first word of either update packet of that window
      belongs to the next window in every case.

Start basis
    While a PATCH_CFG write whose basis differs from the basis in force is pending, the rounds of the
    patch are held as for a pending change of enable, distance or mode (Streams and round order), so
    a reference is never judged between the write and its close. A pending basis alone does not make
    the next window a flush window. The basis comes
    into force at the window close that takes the write, or at once on a patch with no open stream,
    and a reference judged after that takes it.

    The stream start that takes the basis clears the basis in force in the cycle in which it judges
    the reference, and the basis of PATCH_CFG with it, unless a later PATCH_CFG write is still pending.
    Such a write keeps its own basis, which comes into force as usual and is taken by the next start
    that the host causes. The reference judges the basis in cycle L, in which its first beat leaves the
    round buffer (Streams and round order). A read of PATCH_CFG or PATCH_ACTIVE returns the basis when
    its AR handshake is in or before cycle L - 1 and none from cycle L on. When the reference finds
    the round buffer empty and the compressor done with every earlier round, L is T2 + 1, where T2 is
    the TLAST handshake of the reference packet. A reference after a distance change whose round had
    already left the round buffer when the change came into force is judged as a plain round, so it
    takes no basis and the basis stays armed.

When a patch has no open stream anywhere in the block (after reset, after its final round's window has
closed, or while disabled) and none of its rounds waits in the round buffer or is on its way from there
to the window manager, a pending configuration takes effect at once, before the next stream's first
packet is processed. Weight updates are not applied this way. They stay in the pending buffer, and take
its slots, until the patch's next window close.

Writes before a first packet
    On such a patch a write is placed against the patch's next packet by F, the cycle of that packet's
    first beat handshake. A write with H <= F - 6 is in force for the packet, one with H >= F - 3 is
    not, and between them the order is free. A write that is not in force stays pending. When the
    packet opens a stream that stays open, the write takes effect at the first window close of that
    stream. When the packet is dropped, with its TLAST handshake in cycle T, the patch's next packet
    sees the write when its first beat handshake is in cycle T + 3 or later and not when it is in
    cycle T + 1, and for T + 2 the order is free.

Logical readout
---------------

A request names a patch, a basis, the raw outcome and the round in which it was measured. A Z-basis
request uses the X frame bits on data row 0, which the Z lane commits. An X-basis request uses the Z
frame bits on data column 0, which the X lane commits. The request is answered once that lane has
committed the patch through the named round. A window is committed to the frame bits, the logical
history, the committed-through round and the invalid flag of its patch in the cycle after the handshake
of the TLAST word of its update packet. A response therefore never comes before the frame consumer has
accepted the update packet it depends on, and a stalled frame stream holds back the requests that wait
for it. The frame keeps, per patch and basis, the parity of the committed corrections on the logical
support for each of the 32 rounds up to the committed-through round, whether a window committed it or
not, and the parity of everything older. A round that no window committed holds no correction of its
own. The result is the raw outcome XOR the parity of all corrections up to and including the named
round. If the named round is 32 or more rounds behind the committed-through round, expired is set and
the result uses all corrections older than the held rounds. Invalid is set if a window of the patch
failed or was discarded since the patch's last frame clear. Round numbers are compared modulo 2^16
against the patch's committed-through round. Every update packet that covers at least one round sets it
to the packet's last round, which is the end of the commit region for a window, failed or not, and the
last discarded round for a discard. When the committed rounds of a new stream jump backwards or forwards
by 32 or more, every held round is folded into the older parity.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - PATCH_CFG or WEIGHT_CMD write that meets the patch's window close
     - the write belongs to the next window when it is taken in the same cycle as the close. The port
       cycles and the free ones are given under Writes near a close
   * - PATCH_CFG write to a patch with no open stream near the first beat of the patch's next packet
     - as given under Writes before a first packet
   * - PATCH_CFG write that arms a start basis and meets a window close
     - as any PATCH_CFG write (Writes near a close). The basis is in force for every reference judged
       after that close. When the close is a final round's and the next stream's reference follows
       back to back, the hold under Streams and round order keeps that reference until the close, so
       a write pending in time is taken by that stream and a later one by the start after it
   * - PATCH_CFG write of a basis pending at a final round, next stream back to back
     - the next stream's reference is held as for a pending enable and takes the basis
   * - prepared first window that is also a flush window (a final round or a pending change closes
       it)
     - the prepared type's bottom is closed and the other type's open, whatever closes the window
   * - two WEIGHT_CMD writes for the same edge before one close
     - both are sealed to that window and applied in write order, so the later one holds
   * - two PATCH_CFG writes to one patch before one close, or a write of the configuration in force
     - only the last value taken before the close counts, compared with the configuration in force,
       basis included.
       The close is a flush window only when the two differ in enable, distance or mode, so a write
       that restores the configuration in force cancels the flush. When the distance or the enable
       differs as well as the mode, the rules for a distance change or a disable apply
   * - WEIGHT_CMD while the patch's 16 pending entries are in use
     - SLVERR, not taken, STATUS weight error and ``IRQ_WEIGHT_ERROR``. A sealed entry stays in use
       until the lane of its type takes its window, as given under Configuration and weights
   * - LOGICAL_REQ while a request is outstanding
     - SLVERR, not taken. The cycles are given under Logical request
   * - FRAME_CLEAR near the TLAST handshake of an update packet of that patch
     - as given under Frame clear
   * - LOGICAL_REQ near the TLAST handshake of the update packet that completes its round
     - as given under Logical request
   * - FRAME_DATA read near the TLAST handshake of an update packet of that patch
     - as given under Frame clear. The read includes the packet's toggles only when its AR
       handshake is at least one cycle after the packet's TLAST handshake
   * - STATS_CLEAR near a counted event
     - as given under Statistics clear
   * - IRQ_STATUS or STATUS write of 1 near an event that sets that bit
     - as given under Interrupt status
   * - update packets of both lanes ready at once
     - order free, interleaved at packet boundaries only
   * - a packet of a patch whose disable is pending
     - accepted up to the packet that closes the flush window. Every later packet of the patch is
       dropped and counted, also one that arrives before the close has been taken
   * - an AXI4-Lite read and a write of the same register, or a PATCH_ACTIVE read and a PATCH_CFG
       write
     - as given under Host registers
   * - FRAME_ADDR write and FRAME_DATA read
     - the read uses the new address when its AR handshake is at least one cycle after the write's H
   * - FRAME_CLEAR and a FRAME_DATA read, or a window that completes a waiting logical request of
       that patch
     - as given under Frame clear

Reset
-----

While ``i_rst_n`` is low no port accepts a transfer, and ``o_frm_tvalid``, ``o_axil_bvalid``,
``o_axil_rvalid`` and ``o_irq`` are low from the first cycle in which it is low. In the first cycle after reset ``o_syn_tready`` is
high and the AXI4-Lite slave accepts. The lanes then scrub their node RAM and edge banks once, which
takes about 2,100 cycles, and STATUS.ready rises when they are done. The weight tables are scrubbed
to the reset weight of 2 in the same time. Packets received meanwhile are taken as usual, and
their windows are decoded once the scrub is done. Every register returns to its reset value and
every stream is closed.

The block keeps nothing of a transfer that is partly done when reset comes, so the syndrome source,
the frame consumer and the AXI4-Lite master must be reset with it. No write or read response is
given after reset for a request made before it, and the rest of an update packet that was partly
sent is never sent. The first word after reset is the header of a new update packet. An AW or W
handshake after reset starts a new write, which the next W or AW handshake completes, whatever came
before reset. Beats of a syndrome packet that began before reset and go on after it are taken as a
packet of their own, with the TUSER fields of its first beat after reset, and are dropped when they
are fewer than 8.
