// ============================================================================
// dld_xf_mux.sv : engine client selection for load and read ports
// ============================================================================

module dld_xf_mux
  import dld_pkg::*;
  import dld_xform_pkg::*;
(
    input dld_xf_client_e load_source,
    input dld_xf_grant_e  read_grant,

    // Load clients
    input  logic         chest_xf_load_valid,
    output logic         xf_chest_load_ready,
    input  dld_xf_load_t chest_xf_load_data,
    input  dld_exp_t     chest_xf_load_exp,
    input  logic         hdrrm_xf_load_valid,
    output logic         xf_hdrrm_load_ready,
    input  dld_xf_load_t hdrrm_xf_load_data,
    input  dld_exp_t     hdrrm_xf_load_exp,

    // Read clients
    input logic           hdrrm_xf_rd_en,
    input dld_body_addr_t hdrrm_xf_rd_addr,
    input logic           eq_xf_rd_en,
    input dld_body_addr_t eq_xf_rd_addr,
    input logic           fdi_xf_rd_en,
    input dld_body_addr_t fdi_xf_rd_addr,

    // Engine side
    output logic           load_valid,
    input  logic           load_ready,
    output dld_xf_load_t   load_data,
    output dld_exp_t       load_exp,
    output logic           rd_en,
    output dld_body_addr_t rd_addr
);

  // Load stream
  always_comb begin
    load_valid          = 1'b0;
    load_data           = hdrrm_xf_load_data;
    load_exp            = hdrrm_xf_load_exp;
    xf_chest_load_ready = 1'b0;
    xf_hdrrm_load_ready = 1'b0;
    case (load_source)
      CLIENT_CHEST: begin
        load_valid          = chest_xf_load_valid;
        load_data           = chest_xf_load_data;
        load_exp            = chest_xf_load_exp;
        xf_chest_load_ready = load_ready;
      end
      CLIENT_HDRRM: begin
        load_valid          = hdrrm_xf_load_valid;
        xf_hdrrm_load_ready = load_ready;
      end
      default: begin
        load_valid = 1'b0;
      end
    endcase
  end

  // Read port, granted client only
  always_comb begin
    case (read_grant)
      GRANT_HDRRM: begin
        rd_en   = hdrrm_xf_rd_en;
        rd_addr = hdrrm_xf_rd_addr;
      end
      GRANT_EQ: begin
        rd_en   = eq_xf_rd_en;
        rd_addr = eq_xf_rd_addr;
      end
      GRANT_FDI: begin
        rd_en   = fdi_xf_rd_en;
        rd_addr = fdi_xf_rd_addr;
      end
      default: begin
        rd_en   = 1'b0;
        rd_addr = fdi_xf_rd_addr;
      end
    endcase
  end

endmodule
