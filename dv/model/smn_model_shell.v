module smn_model_shell (
    input wire clk,
    input wire rst_n
);
endmodule
