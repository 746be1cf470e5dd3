// one corrupted beat on the next sequenced flit of a link, downward (parent to child) or upward

task automatic arm_strike(int l, bit down, int beat, logic [31:0] mask);
  @(negedge clk);
  if (down) begin
    u_tree.strike_beat_ab[l] = beat;
    u_tree.strike_mask_ab[l] = mask;
    u_tree.strike_ab[l] = 1'b1;
  end else begin
    u_tree.strike_beat_ba[l] = beat;
    u_tree.strike_mask_ba[l] = mask;
    u_tree.strike_ba[l] = 1'b1;
  end
endtask

function automatic bit strike_landed(int l, bit down);
  return down ? u_tree.struck_ab[l] : u_tree.struck_ba[l];
endfunction

function automatic int unsigned strike_misses(int l, bit down);
  return down ? u_tree.strike_missed_ab[l] : u_tree.strike_missed_ba[l];
endfunction

// waits for the strike, disarms it and returns the header beat of the flit as it was sent
task automatic await_strike(int l, bit down, output logic [31:0] header, input int limit = 4000);
  int waited = 0;
  while (!strike_landed(l, down) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  env.check(strike_landed(l, down), $sformatf("link %0d %s: no sequenced flit struck within %0d cycles", l,
                                              down ? "down" : "up", limit));
  header = down ? u_tree.struck_header_ab[l] : u_tree.struck_header_ba[l];
  disarm_strike(l, down);
endtask

task automatic disarm_strike(int l, bit down);
  @(negedge clk);
  if (down) u_tree.strike_ab[l] = 1'b0;
  else u_tree.strike_ba[l] = 1'b0;
endtask
