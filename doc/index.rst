Baffin-PSW
==========

Baffin-PSW is a 32-port PCIe 5.0 switch with x4 ports, two virtual channels
and a four-leaf, eight-plane Clos fabric that chooses planes per TLP while it
keeps PCIe transaction ordering.

.. toctree::
   :maxdepth: 2

   architecture
   interface
   registers
   ordering
   design_review
   verification
