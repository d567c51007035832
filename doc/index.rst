Keynsham-VR
===========

.. toctree::
   :maxdepth: 1

   interface
   spec/overview
   spec/dpwm
   spec/vloop
   spec/link
   spec/protocol
   spec/enum
   spec/lock
   spec/share
   spec/seq
   spec/prot
   verification
   verification_models
   design_review
