..
   ============================================================================
   index.rst : documentation contents
   ============================================================================

######################################
Pawcatuck-BDM
######################################

Pawcatuck-BDM is an MF-TDMA burst demodulator and 5G NR LDPC decoder for one
return carrier per instance.

.. toctree::
   :maxdepth: 2

   interface
   design
   verification
   design_review
   known_issues
