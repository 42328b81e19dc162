// PE control entry switch checker

module ats_pe_entry_switch_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [NUM_LINKS-1:0][NUM_LINKS-1:0] grant_to_input,
    input logic        [NUM_LINKS-1:0]                in_valid,
    input logic        [NUM_LINKS-1:0]                in_pop,
    input logic        [NUM_LINKS-1:0]                out_valid,
    input ctrl_entry_t [NUM_LINKS-1:0]                out_entry,
    input logic        [NUM_LINKS-1:0]                out_ready,
    input logic        [NUM_LINKS-1:0]                link_up
);

  for (genvar in = 0; in < NUM_LINKS; in++) begin : gen_input
    logic [NUM_LINKS-1:0] grants;
    always_comb begin
      for (int out = 0; out < NUM_LINKS; out++) grants[out] = grant_to_input[out][in];
    end

    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants))
    else $error("pe_entry_switch: input %0d granted by two outputs", in);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) in_pop[in] |-> in_valid[in])
    else $error("pe_entry_switch: input %0d popped while empty", in);
  end

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    // Entries toward a link that stays up are held until taken
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[out] && !out_ready[out] && link_up[out] ##1 link_up[out] |->
            out_valid[out] && $stable(
        out_entry[out]
    ))
    else $error("pe_entry_switch: output %0d dropped an entry before the link took it", out);

    a_only_up :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[out] |-> link_up[out])
    else $error("pe_entry_switch: output %0d offers an entry to a link that is not up", out);

    a_addressed :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[out] |-> out_entry[out].entry_type[3])
    else $error("pe_entry_switch: output %0d sends a link entry", out);
  end

endmodule
