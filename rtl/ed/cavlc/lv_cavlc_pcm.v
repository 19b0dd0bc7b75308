// ============================================================================
// lv_cavlc_pcm.v : I_PCM alignment and sample word registers
// ============================================================================
module lv_cavlc_pcm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] head,
    input  wire [ 2:0] bit_phase,
    input  wire        load,
    input  wire        load_high,
    output wire [ 2:0] pad,
    output wire [ 7:0] pad_bits,
    output wire [63:0] word
);

    reg [31:0] pcm_low_reg;
    reg [31:0] pcm_high_reg;

    assign pad      = 3'd0 - bit_phase;
    assign pad_bits = head[31:24] >> (4'd8 - {1'b0, pad});
    assign word     = {pcm_high_reg, pcm_low_reg};

    wire [31:0] pcm_bytes = {head[7:0], head[15:8], head[23:16], head[31:24]};

    always @(posedge clk) begin
        if (!rst_n) begin
            pcm_low_reg  <= 32'd0;
            pcm_high_reg <= 32'd0;
        end else if (load) begin
            if (load_high) begin
                pcm_high_reg <= pcm_bytes;
            end else begin
                pcm_low_reg <= pcm_bytes;
            end
        end
    end

endmodule
