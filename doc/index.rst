.. ============================================================================
.. index.rst : Gamelan-PCIeSW datasheet
.. ============================================================================

==============
Gamelan-PCIeSW
==============

Gamelan-PCIeSW is an eight-port PCI Express 4.0 switch with two virtual
channels, cut-through forwarding through a 256 KiB shared buffer and a data
link layer with replay on every port.

.. toctree::
   :maxdepth: 2

   architecture
   interface
   registers
   verification
   design_review
   models
