// -----------------------------------------------------------------------------
// pav_win_profile_pkg.sv
// Window cache read profile under bank contention
// -----------------------------------------------------------------------------
package pav_win_profile_pkg;

  // ---------------------------------------------------------------------------
  // Ports of the integer search
  // ---------------------------------------------------------------------------

  localparam int PROFILE_WINDOW = 0;
  localparam int PROFILE_DEC = 1;
  localparam int PROFILE_SOURCE = 2;
  localparam int PROFILE_PORTS = 3;

  // ---------------------------------------------------------------------------
  // Profile with every reader at full rate
  // ---------------------------------------------------------------------------

  // Least, median, 90th and 99th percentile latency in cycles, from the
  // request edge to the edge that samples the response, each the highest of
  // the three builds of the window cache test. The integer search testbench
  // draws its port latencies from these, and the window cache testbench fails
  // when it measures more.
  localparam int PROFILE_LATENCY[PROFILE_PORTS][4] = '{
      '{7, 7, 13, 24},
      '{7, 10, 12, 14},
      '{2, 2, 2, 2}
  };

  // Refused request cycles in percent
  localparam int PROFILE_REFUSED[PROFILE_PORTS] = '{40, 50, 27};

endpackage
