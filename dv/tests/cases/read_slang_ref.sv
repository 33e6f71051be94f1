// ============================================================================
// read_slang_ref.sv
// Smallest case of a ref argument that read_slang drops
// ============================================================================

module read_slang_ref (
    input  logic [3:0] a_i,
    input  logic [3:0] b_i,
    output logic [7:0] list_o
);

  typedef logic [1:0][3:0] list_t;

  function automatic void put(ref list_t list, input int unsigned index, input logic [3:0] value);
    list[index] = value;
  endfunction

  always_comb begin
    list_t list;
    list = '1;
    put(list, 0, a_i);
    put(list, 1, b_i);
    list_o = list;
  end

endmodule
