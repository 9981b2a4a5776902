// Counts the macro it is bound into under the RAM shape that holds it.
module ib_ram_macro_tally #(
    parameter string MACRO = ""
) ();

  // The shape is the second name of the instance path.
  initial begin
    automatic string path = $sformatf("%m");
    automatic int first = -1;
    automatic int second = path.len();
    for (int index = 0; index < path.len(); index++) begin
      if (path[index] == ".") begin
        if (first < 0) begin
          first = index;
        end else if (second == path.len()) begin
          second = index;
        end
      end
    end
    ib_ram_macro_tally_pkg::census[{path.substr(first + 1, second - 1), " ", MACRO}]++;
  end

endmodule
