Node
====

A node is the agent of one ring stop. It holds the core's private L2 and
joins the protocol on the core's behalf. It is built from four units that
meet through the types of ``lnc_node_pkg``:

==================  =====================================================
unit                job
==================  =====================================================
``lnc_l2``          core port, L2 tags and data, write-back buffer, L1
                    recall and release, hits, installs and evictions
``lnc_node_req``    eight MSHRs, probe issue, responses, reissue,
                    escalation, fill reception and the fill timeout
``lnc_node_snoop``  dual tags, presence filter, the snoop pipeline,
                    owner replies and nacks, transfer windows, escalation
                    records
``lnc_node``        wiring, the node's ring port (one stop command per
                    cycle) and the block send queue
==================  =====================================================

The atomics unit (``lnc_node_amo``) sits beside the L2 pipeline. It
computes every read-modify-write on a line that the node owns and keeps
the LR reservation.

Ports of ``lnc_node``
---------------------

``lnc_node`` takes ``Cfg``, its stop number ``StopId`` and the core port
types ``core_req_t`` and ``core_rsp_t`` as parameters.

==================  =========  =========================  ==============================================
port                direction  type                       description
==================  =========  =========================  ==============================================
``clk_i``           in         ``logic``                  cluster clock
``rst_ni``          in         ``logic``                  node reset, active low (cluster or node-local)
``core_req_i``      in         ``core_req_t``             request and release channels from the core
``core_rsp_o``      out        ``core_rsp_t``             response and recall channels to the core
``view_i``          in         ``stop_view_t``            slot in the stop's first stage
``view_data_i``     in         ``line_data_t``            data of that slot
``cmd_o``           out        ``stop_cmd_t``             command for that slot
``insert_data_o``   out        ``line_data_t``            data of an inserted block
``take_o``          out        ``logic``                  copy the passing block and set the delivery bit
``ready_i``         in         ``logic``                  ring stamped and every home initialized
``rt_cfg_i``        in         ``rt_cfg_t``               retry limit, fill timeout, window, filter enable
``power_i``         in         ``node_power_ctrl_t``      drain, flush and cold-start requests
``power_o``         out        ``node_power_status_t``    drain, flush and cold-start progress
``events_o``        out        ``node_events_t``          one-cycle event pulses for the counters
==================  =========  =========================  ==============================================

The core port accepts nothing while ``rst_ni`` is low or ``ready_i`` is
low.

Interfaces
----------

Every channel below is valid/ready unless it says otherwise. Payloads are
held stable until taken.

======================  ====================  ================================  ==================================================
channel                 from                  to                                payload and contract
======================  ====================  ================================  ==================================================
miss                    ``lnc_l2``            ``lnc_node_req``                  ``miss_req_t``. A request that the L2 cannot
                                                                                serve. The request engine merges it into an MSHR
                                                                                of the same line or allocates one, and is not
                                                                                ready while it can do neither. The payload is held
                                                                                until taken, except that a pending Upgrade whose
                                                                                copy is lost turns into ReadUnique while offered.
fill                    ``lnc_node_req``      ``lnc_l2``                        ``fill_t``. Data or an Upgrade grant with the
                                                                                state to keep. State I means the data serves the
                                                                                waiting accesses only (stale fill).
stale mark              ``lnc_node_req``      ``lnc_l2``                        One bit per MSHR, a level. The L2 reads it in the
                                                                                hand-over cycle to decide whether a Read-Only fill
                                                                                is kept.
fill done               ``lnc_l2``            ``lnc_node_req``                  ``fill_done_t``, a pulse once the line is installed
                                                                                and the core has taken every response that the
                                                                                fill answers. Only then may the MSHR stop nacking
                                                                                and free, because a fill of E or M held in the
                                                                                response channel still belongs to the core.
MSHR view               ``lnc_node_req``      ``lnc_node_snoop``                ``mshr_view_t [MSHRs]``, a level. Read at the
                                                                                decision stage of every probe.
probe seen              ``lnc_node_snoop``    ``lnc_node_req``, ``lnc_l2``      ``probe_seen_t`` with a valid strobe, a pulse at
                                                                                commit time for every invalidating probe from
                                                                                another stop, with whether the probe left the node
                                                                                nacked. Drives Upgrade conversion and stale fills.
invalidation hold       ``lnc_node_snoop``    ``lnc_node_req``                  The line of a sharer invalidation decided at t+2,
                                                                                a level for one cycle at the commit. A queued
                                                                                Upgrade of that line waits one frame.
snoop command           ``lnc_node_snoop``    ``lnc_l2``                        ``snoop_cmd_t``. Change the core-side copy
                                                                                (invalidate, share, give up) or fetch data. The L2
                                                                                takes a command in the cycle it is offered, ahead
                                                                                of every other source, and finishes a state change
                                                                                in one pass. An L1 copy that the change removes is
                                                                                marked in the core-side tags as owing a recall.
                                                                                Only a command that needs data from the L1 waits,
                                                                                in room that ``reply room`` promised.
snoop lock              ``lnc_node_snoop``    ``lnc_l2``                        ``snoop_lock_t [2]``, a level per half. Valid from
                                                                                the owner decision at t+2 until the probe's command
                                                                                has entered the L2 pipeline, or until the commit
                                                                                cycle when the probe leaves no command. Core
                                                                                requests to a locked line park.
reply room              ``lnc_l2``            ``lnc_node_snoop``                A level. The L2 has room to park one more owner
                                                                                reply that waits for an L1 recall. Without it the
                                                                                owner nacks any probe that needs data.
snoop data              ``lnc_l2``            ``lnc_node_snoop``                ``snoop_data_t``. Data for an owner reply, after
                                                                                any recall.
hand-over               ``lnc_node``          ``lnc_l2``                        One strobe per parity, the bank-read cycle of that
                                                                                half of the snoop pipeline. Core-side changes that
                                                                                a probe can see happen only then.
directory update        ``lnc_l2``            ``lnc_node_snoop``                ``dir_update_t``, offered only in the hand-over
                                                                                cycle of the line's parity, where the snoop unit
                                                                                holds ready high. For ``DirEvict`` the state is
                                                                                the one left. Every install, eviction and core-
                                                                                side state change, for the dual tags and the
                                                                                presence filter.
block send              any unit              ``lnc_node``                      ``block_send_t`` with 512-bit data. Data replies,
                                                                                write-backs and notices wait here for a slot of
                                                                                their kind.
sent                    ``lnc_node``          ``lnc_node_snoop``                A line address and a pulse when the node inserts a
                                                                                block or notice. It restarts the transfer window
                                                                                of the line.
atomic operation        ``lnc_l2``            ``lnc_node_amo``                  ``amo_req_t`` and the line's data, a pulse from the
                                                                                L2 pipeline's data stage for an AMO, LR or SC on
                                                                                a line that the node owns.
atomic result           ``lnc_node_amo``      ``lnc_l2``                        ``amo_rsp_t``, a pulse ``AmoLatency`` cycles after
                                                                                the operation: the new line, whether to write it,
                                                                                the old word and the SC outcome.
reservation clear       ``lnc_l2``            ``lnc_node_amo``                  A line address and a pulse for every eviction and
                                                                                every snoop command that takes a line from the L2.
reservation             ``lnc_node_amo``      ``lnc_node_snoop``, ``lnc_l2``    ``reservation_t``, a level. The snoop unit nacks
                                                                                probes from other stops to the line while
                                                                                ``window`` is high, escalated probes excepted.
power                   ``lnc_node``          ``lnc_l2``, ``lnc_node_snoop``    ``node_power_ctrl_t``: ``drain`` closes the core
                                                                                request channel, ``flush`` starts the L2 walk that
                                                                                writes back M lines and sends notices for E lines,
                                                                                ``cold_init`` clears the tags, dual tags and filter.
======================  ====================  ================================  ==================================================

The ring port
-------------

The stop shows one slot a cycle. ``lnc_node`` builds the one stop command
for that slot from three sources: the request engine (removal of its own
returning probe, reading and clearing its response three cycles later,
probe insertion, removal or take of a block addressed to the node), the
snoop unit (the response write into the trailing slot) and the send
queue (insertion of a block or a notice). Insertion follows the stop's
rules: an empty slot of the right kind that is not reserved for another
stop, and never a slot that the node emptied in the same pass.
