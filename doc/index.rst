Cromer-TRE
==========

Cromer-TRE is a TCP stream reassembly engine for two 100GbE ports. It delivers every tracked TCP
direction to the scanner as one in-order byte stream, and it forwards every frame unchanged on a
pass-through stream with its flow ID.

.. toctree::
   :maxdepth: 2

   design
   interface
   parse
   flow
   fcache
   tcpst
   age
   seg
   mem
   buf
   frag
   emit
   csr
   model
   verification
   synthesis
   design_review
