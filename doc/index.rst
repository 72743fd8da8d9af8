=====================
Snezka-D2D datasheet
=====================

.. toctree::
   :maxdepth: 2

   overview
   interface
   flit
   link
   units/link_manager
   registers
   microarchitecture
   units/cxs_ingress
   units/packer
   units/link_layer
   units/unpacker
   units/cxs_egress
   units/lane
   units/fec_link
   models
   design_review
   known_issues
   synthesis
   verification
   fec
