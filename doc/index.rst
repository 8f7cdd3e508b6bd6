Ermine-HN
=========

.. toctree::
   :maxdepth: 1

   architecture
   coherent_port
   protocol
   registers
   integration
   test_plan
   synthesis
   units/common
   units/ingress
   units/tracker
   units/snoop_filter
   units/snoop
   units/protocol_engine
   units/direct_transfer
   units/memory_interface
   units/register_block
   units/atomic
   units/iobridge
   units/safety
