Lancelet-CRI interface
======================

Lancelet-CRI is one synchronous block. Every port is sampled on the rising
edge of ``clk_i``, and ``rst_ni`` is an active-low asynchronous reset that
is synchronized on deassertion inside the block. The top level is
``lnc_cluster``. Its structured ports use the types of ``lnc_pkg`` by
default, and each struct type is a type parameter so that an integrator can
pass an equivalent type of its own.

Parameters
----------

========================  ==========================  ================================================
parameter                 default                     meaning
========================  ==========================  ================================================
``Cfg``                   ``lnc_pkg::DefaultCfg``     build configuration (nodes, homes, frames, sizes)
``core_req_t``            ``lnc_pkg::core_req_t``     core port, core to node
``core_rsp_t``            ``lnc_pkg::core_rsp_t``     core port, node to core
``axi_req_t``             ``lnc_pkg::axi_req_t``      AXI4 request channels (AW, W, AR and B/R ready)
``axi_rsp_t``             ``lnc_pkg::axi_rsp_t``      AXI4 response channels (B, R and AW/W/AR ready)
``apb_req_t``             ``lnc_pkg::apb_req_t``      APB4 request
``apb_rsp_t``             ``lnc_pkg::apb_rsp_t``      APB4 response
========================  ==========================  ================================================

Three configurations are provided. ``DefaultCfg`` is the product: eight
nodes with 128 KiB L2s, two homes, the I/O stop and eight frames.
``LayoutCfg`` differs only in a 16 KiB L2 and is the size taken through
place and route. ``FormalCfg`` has three nodes, one home, the I/O stop and
four frames, with small tables, and is the size of the proofs.

Ports
-----

==================  =========  =========================  ===============================================
port                direction  type                       description
==================  =========  =========================  ===============================================
``clk_i``           in         ``logic``                  cluster clock, 450 MHz target
``rst_ni``          in         ``logic``                  cluster reset, active low, asynchronous
``core_req_i``      in         ``core_req_t [N]``         request and release channels of each node's core
``core_rsp_o``      out        ``core_rsp_t [N]``         response and recall channels of each node's core
``mem_req_o``       out        ``axi_req_t [H]``          AXI4 master of each home, 256-bit data
``mem_rsp_i``       in         ``axi_rsp_t [H]``          AXI4 master of each home, responses
``dma_req_i``       in         ``axi_req_t``              AXI4 slave of the I/O bridge, 256-bit data
``dma_rsp_o``       out        ``axi_rsp_t``              AXI4 slave of the I/O bridge, responses
``apb_req_i``       in         ``apb_req_t``              APB4 slave of the register block
``apb_rsp_o``       out        ``apb_rsp_t``              APB4 slave of the register block
``irq_o``           out        ``logic``                  level interrupt, error and event status
==================  =========  =========================  ===============================================

``N`` is ``Cfg.num_nodes`` and ``H`` is ``Cfg.num_homes``. Arrays are
unpacked and indexed by node or home number.

Core port
---------

Each node has four ready/valid channels to its core. A transfer takes
place in a cycle in which both valid and ready are high. Valid never
waits for ready, and the payload is held stable until the transfer.

========  ==============  ==================  ===========================================
channel   direction       payload             use
========  ==============  ==================  ===========================================
request   core to node    ``core_request_t``  line requests, AMO, LR and SC, maintenance
response  node to core    ``core_response_t`` fills, grants, completions and errors
recall    node to core    ``core_recall_t``   invalidate, share or fetch an L1 line
release   core to node    ``core_release_t``  recall answers and L1 write-backs
========  ==============  ==================  ===========================================

The core must answer a recall without waiting for any of its own
requests, and the node accepts a release without waiting for anything but
its L2 array. Fills carry the state the L1 may keep (I, S, E or M). A fill
with state I returns data for the waiting access only.
