// =============================================================================
// sre_binds_common.sv : checker binds for the shared modules
// =============================================================================

bind sre_fifo sre_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_sre_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind sre_fifo_ram sre_fifo_ram_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_sre_fifo_ram_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .count     (count),
    .read_issue(issue),
    .read_addr (read_ptr_reg),
    .write_addr(write_ptr_reg)
);

bind sre_skid_buffer sre_skid_buffer_checker #(
    .WIDTH(WIDTH)
) u_sre_skid_buffer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind sre_ram_1r1w sre_ram_1r1w_checker #(
    .DEPTH            (DEPTH),
    .WIDTH            (WIDTH),
    .ADDR_W           (ADDR_W),
    .REGISTERED_INPUTS(REGISTERED_INPUTS)
) u_sre_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
