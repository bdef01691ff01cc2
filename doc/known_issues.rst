Known issues
============

Features not yet built
----------------------

- Layout is done unit by unit. The top is about a million cells at full
  size. A reduced-size top was neither built nor synthesized, because the
  table sizes are package constants that the RTL does not take as
  parameters, and because the tables are macros while most cells are 512-bit
  datapath and control, smaller tables were judged not to bring the top near
  the 40,000 cells that ``make pnr`` takes (a judgement, not a measurement).
  ``make pnr`` passes on brg_adapt only. brg_ord_tbl and brg_e2e (140 and
  100 macros) have not been laid out, and the units above 40,000 cells
  (brg_host_tx, brg_egress, brg_ingress, brg_eject, brg_match) cannot be laid
  out by the target.
- The gate-level X check (``make gate_xcheck``) fails: from an unknown start
  in Icarus, the synthesized top drives an unknown ``o_cmd_tready`` from
  cycle 4,100 after reset and an unknown ``o_evt_tvalid`` from cycle 4,106,
  with idle inputs. The source is bit 4 of ``ram_count_r`` in the
  match-request FIFO of each ingress port (``u_pkt.u_mreq``, a
  ``brg_fifo_ram``), a register with a synchronous reset whose reset logic
  the synthesis merged into its data input so that the reset value 0 comes
  out only through the flop's own output and its inverse. For either value of
  the flop the input is 0 in reset, so the register resets in hardware, but a
  flop that starts unknown stays unknown in simulation. The unknown reaches
  the matching engine's issue stage when the engine starts, 4,100 cycles
  after reset, and from there the two outputs. A three-valued evaluation of
  every register of the netlist with a low-active synchronous reset found no
  other such register; registers whose reset passes an enable were not
  screened. The check has no way yet to tell this case apart, so it fails.
  The 400-cycle check and the top-level tests ``smoke`` and ``data_random`` on
  the netlist against an RTL peer (``make gate_top``) pass. All of these ran on
  the netlist of the RTL before the cross-unit paths were cut. Release 1.0
  waits on this check and on layout.

Missed targets
--------------

- The full design misses 575 MHz by 33 ps. ``make synth`` (hierarchical
  synthesis of the full-size brg_top on ASAP7) gives a worst setup slack of
  -33 ps after fanout repair, with 83 failing endpoints (990,455 cells, 839
  macros), down from -674 ps and 10,261 endpoints before the cross-unit paths
  were cut. Every failing endpoint is on one path: an ingress buffer's queue
  count, through its read grant to the ejection engines and their read
  request, which depends on the grant, back into the buffer's head and queue
  registers. A registered non-empty flag per queue for the grant made it
  worse (-176 ps, because the grant shares its net with about 200 queue
  selects) and was taken back. Every unit meets the period when synthesized
  alone. Paths from
  ``i_rst_n`` are timed apart (95 ps), because the reset tree is built at
  placement.

- The layout of brg_csr (``make pnr UNIT=brg_csr``) misses hold at the fast
  corner by 20 ps on 127 outputs (``o_cfg``, ``o_axil_*``, ``o_irq``), each a
  flop through its output buffer. It is routed with no DRC violation and
  meets setup at both corners (139 and 675 ps) and hold at the slow corner
  (71 ps). The flow's hold repair saw no violation, so the extraction after
  routing finds these paths at least 50 ps faster than its estimate. A second
  layout with a hold margin of 80 ps stopped in clock tree synthesis at the
  flow's limit of hold buffers.

Formal proofs
-------------

``make formal`` runs five proofs, all bounded (the depths are in the Formal
proofs section of the verification document). None is unbounded: ``abc pdr``
ran 5 to 10 minutes on the order, ingress, credit and ejection harnesses
without converging.

- The credit proof covers brg_ingress alone against a harness sender that
  keeps the egress counters, not the egress RTL, for 26 cycles with
  single-flit packets. Packets cut by an INIT, the 1,024-cycle INIT repeat
  and a sender reset are not covered, and the sender confirmed after a link
  restart is reached only at step 26, at the depth limit.
- The order proof runs at 64 flows, because brg_ord_tbl's flag banks hold 32
  flows per word and do not elaborate at the formal size of 8 flows. Of its
  75 steps, 64 are the table's start-up sweep, so it covers 11 cycles of
  traffic.
- The ingress proof covers brg_ingress_buf alone for 11 steps; drops made in
  the rest of brg_ingress are not covered.
- The matching proof is bounded to 40 cycles (about three operations per
  context) and assumes no hand-off, cancel, disable or resume. Those are
  checked in the matching unit tests by the bind module, up to a context's
  first such operation.
- The ejection proof runs 16 steps with packets of at most two flits, too
  short to reach its 24-cycle bound. The bound can hold for responses only:
  complete responses are served before complete requests, so steady response
  traffic can hold a complete request back without limit.

Weaknesses
----------

- At a hand-off the context's entries stay in the stores until RESUME_CTX
  purges them, so chains shared with other contexts stay long meanwhile.
- A purge that keeps meeting operations on a header's bins holds back every
  post of every context for up to three frames until it takes the lock. The
  purge bound of the specification is counted in frames, and a frame can run
  past 18 cycles when walks collide in one bank after overflow placement.
- The specification gives no time bound for HANDOFF_DONE; the top-level
  testbench waits up to 10,000 cycles for an expected matching event.
- With both ejection streams released together and twelve one-beat
  NOT_MATCHED packets waiting for each, the 24 packets left in 22 cycles, so
  each stream had idle beats while packets were present (top ctx_counters).
  The ejection idle assertion checks only whole idle cycles beside a complete
  packet at a granted read port, not a rate below one beat per cycle.
- An ack flit read takes an ejection engine's read port when both engines are
  reading, which can leave one idle beat on a stream at full rate.
- Dispatch loses rate when packets of one ordered flow on both host streams
  are pinned to a port that the other engine holds. The flow lookup answers as
  of its request cycle, so an ack reaches the dispatch up to two cycles after
  it arrives and a flow stays pinned that much longer. Full host rate with
  ordered packets is not shown (``unit/host_tx throughput_ordered`` below).
- A freed packet ID is offered again two cycles after its free at the
  earliest, because the offered IDs wait in a two-entry register queue.
- A write to CLASS_VC or LOCAL_NID reaches host injection one cycle after the
  register block, which keeps its own copies. No test changes CLASS_VC while
  packets are in flight.
- The per-context counters are not tested across their wrap at 2^32. A read
  of CTX_STATE or CTX_NEXT_SEQ relies on the matching engine answering within
  8 cycles (asserted); the register block has no time-out for it.
- The flow table's four count tables take 128 macros, one per 128 entries.
  The ingress buffer keeps a copy of its flit RAM per host stream (36 macros
  per port).
- The INIT rules of the link were model-checked without a control flit that
  carries both an INIT and an INIT_ACK, and without the ingress putting its
  INIT on the egress's INIT_ACK flit; the ingress and the top-level tests
  cover both. The free pipeline model covers one entry of a flow-table flag
  word, one cookie per ACK event and a one-entry candidate queue.
- The table and tracker runs of the Murphi models describe the design before
  the flow lookup answered from registers and before the packet-ID offer
  queue. They were not updated, so the forwarding now done by the dispatch,
  the offer queue and its delayed count of fresh IDs rest on the unit tests,
  the top-level tests and the order proof.
- Mutants (``make mutants``, deliberate one-line test bugs in
  ``dv/mutants/mutants.tsv``): rows 16, 18 and 43 survive and are proved
  equivalent to the design by Yosys in every mutant run (reasons in
  ``dv/mutants/equivalent.tsv``). Row 42 survives and is waived without a
  proof (reason in ``dv/mutants/waivers.tsv``), because the flow table it
  touches is a separate unit whose read data it changes. Every other row is
  killed. Rows 34 to 41 were written by hand for logic added after the draw
  (counter forwarding, flag-bank and freed-generation forwarding, and the
  dispatch line that replaced row 13), not drawn with the script.

Failing tests
-------------

- ``unit/host_tx throughput_ordered 1`` delivers 981 of 1,000 packets in its
  window and needs 996. Its flow-table stand-in acknowledges an ordered
  packet in the cycle its update is presented, and the design before the
  flow lookup was registered passed only by forwarding such same-cycle acks.
  With acks held back four cycles that design also delivered 984, and 943 to
  977 with 8 to 20 cycles. The top-level dispatch rate with the real tracker
  (top ``dispatch_rate``) still passes at one dispatch per cycle. This test
  passed before and now fails.
