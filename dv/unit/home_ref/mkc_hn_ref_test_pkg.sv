// Reference model of the home with the script that drives its self-test.
package mkc_hn_ref_test_pkg;
  import mkc_fabric_pkg::*;

  `include "mkc_hn_ref_model.svh"
  `include "mkc_hn_coherence.svh"
  `include "mkc_hn_ref_script.svh"
endpackage
