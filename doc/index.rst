Caldera-NoC
===========

Caldera-NoC is the network on chip of a convolution inference accelerator. It
joins 56 convolution tiles and two memory regions through an 8x8 mesh of
virtual-channel routers with 256-bit flits. A 2x2 activation buffer sits in
the middle of the mesh and a 1x4 weight memory lies on the west edge. Each
region removes the routers under it and is reached through access points, the
links from the surrounding routers into the region.

Packets are routed by tables that software loads over APB. Every router holds
one entry per destination with an escape port for each message class and a
mask of adaptive ports. The escape routes of each class form an acyclic
channel dependency graph, so the escape channels alone can always drain the
network, and adaptive channels may take any port the mask permits and fall
back to escape. Express traffic, selected by AxQOS, uses the escape routes on
channels of its own and always wins switch allocation.

Each tile reaches the network through an AXI4 initiator interface that splits
bursts into chunks of at most 128 bytes, reserves reorder-buffer space, and
returns responses in per-ID order. Each access point has a target interface
that issues the chunks to the region's AXI4 ports through the region wrapper.

.. toctree::
   :maxdepth: 1

   interface
   registers
   router
   initiator
   initiator_tile
   ordering_model
   router_model
   target
   verification_mesh
   verification_top
   verification_stream
   formal
   coverage
   implementation
   stream
   stream_design
   stream_tile
   design_review
   known_issues
