Hunedoara-SCL
=============

Hunedoara-SCL is a 5G NR PDCCH blind decoder with two CRC-aided SCL engines of
list size 8. It decodes every distinct candidate and payload size of a slot
once, tests each decode against up to eight RNTIs per carrier, and writes a
status record for every table entry in table order.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   decoder
   verification
   design_review
