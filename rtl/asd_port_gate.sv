// Output gate that holds the ports low from the fall of rst_n to the synchronized release.
module asd_port_gate #(
    parameter int WIDTH = 1
) (
    input  logic             rst_n,
    input  logic             rst_sync_n,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  assign out = in & {WIDTH{rst_n & rst_sync_n}};

endmodule
