// Region table of an APB register file, with base and limit staged until REGION_CTRL.
module bzm_region_table
  import bzm_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_setup,
  input  logic                         i_write_setup,
  input  logic        [APB_ADDR_W-1:0] i_paddr,
  input  logic        [APB_DATA_W-1:0] i_pwdata,
  output logic                         o_selected,     // address in the region block
  output logic                         o_mapped,       // and a defined word of it
  output logic        [APB_DATA_W-1:0] o_read_value,
  output logic                         o_write,        // access phase of a region write
  output logic                         o_commit,       // access phase of a REGION_CTRL write
  output logic        [  REGION_W-1:0] o_write_index,
  output region_t     [   REGIONS-1:0] o_regions
);

  // REGISTER MAP
  localparam logic [3:0] REGION_BLOCK = 4'h1;  // 0x100 to 0x1FF, 0x20 per region

  // word within a region's block
  localparam logic [2:0] REGION_BASE_LO = 3'd0;
  localparam logic [2:0] REGION_BASE_HI = 3'd1;
  localparam logic [2:0] REGION_LIMIT_LO = 3'd2;
  localparam logic [2:0] REGION_LIMIT_HI = 3'd3;
  localparam logic [2:0] REGION_CTRL = 3'd4;

  localparam int unsigned PAGE_LO_W = APB_DATA_W - REGION_GRAIN_W;
  localparam int unsigned PAGE_HI_W = PAGE_W - PAGE_LO_W;

  // STATE
  region_t [REGIONS-1:0]             regions_r;
  logic    [REGIONS-1:0][PAGE_W-1:0] base_stage_r;
  logic    [REGIONS-1:0][PAGE_W-1:0] limit_stage_r;
  logic                              write_region_r;
  logic    [REGION_W-1:0]            write_region_index_r;
  logic    [         2:0]            write_region_word_r;

  // READ DECODE
  logic [REGION_W-1:0] region_index;
  logic [         2:0] region_word;
  logic [  PAGE_W-1:0] base_staged;
  logic [  PAGE_W-1:0] limit_staged;

  assign o_selected   = i_paddr[1:0] == 2'b00 && i_paddr[APB_ADDR_W-1:8] == REGION_BLOCK;
  assign region_index = i_paddr[5+:REGION_W];
  assign region_word  = i_paddr[4:2];
  assign base_staged  = base_stage_r[region_index];
  assign limit_staged = limit_stage_r[region_index];

  always_comb begin
    o_mapped     = 1'b1;
    o_read_value = '0;
    case (region_word)
      REGION_BASE_LO:  o_read_value = {base_staged[PAGE_LO_W-1:0], REGION_GRAIN_W'(0)};
      REGION_BASE_HI:  o_read_value = APB_DATA_W'(base_staged[PAGE_W-1:PAGE_LO_W]);
      REGION_LIMIT_LO: o_read_value = {limit_staged[PAGE_LO_W-1:0], REGION_GRAIN_W'(0)};
      REGION_LIMIT_HI: o_read_value = APB_DATA_W'(limit_staged[PAGE_W-1:PAGE_LO_W]);
      REGION_CTRL: begin
        o_read_value[0]   = regions_r[region_index].enable;
        o_read_value[5:4] = regions_r[region_index].policy;
      end
      default: o_mapped = 1'b0;
    endcase
  end

  // STAGING AND COMMIT
  // The write is decoded in the setup phase and applied in the access phase, as are the
  // other registers of the file.
  logic [   PAGE_W-1:0] write_base_staged;
  logic [   PAGE_W-1:0] write_limit_staged;
  logic [PAGE_LO_W-1:0] page_lo;
  logic [PAGE_HI_W-1:0] page_hi;

  assign write_base_staged  = base_stage_r[write_region_index_r];
  assign write_limit_staged = limit_stage_r[write_region_index_r];
  assign page_lo            = i_pwdata[APB_DATA_W-1:REGION_GRAIN_W];
  assign page_hi            = i_pwdata[PAGE_HI_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regions_r            <= '0;
      base_stage_r         <= '0;
      limit_stage_r        <= '0;
      write_region_r       <= 1'b0;
      write_region_index_r <= '0;
      write_region_word_r  <= '0;
    end else begin
      write_region_r <= i_write_setup && o_selected;
      if (i_setup) begin
        write_region_index_r <= region_index;
        write_region_word_r  <= region_word;
      end

      if (write_region_r) begin
        case (write_region_word_r)
          REGION_BASE_LO: base_stage_r[write_region_index_r][PAGE_LO_W-1:0] <= page_lo;
          REGION_BASE_HI: base_stage_r[write_region_index_r][PAGE_W-1:PAGE_LO_W] <= page_hi;
          REGION_LIMIT_LO: limit_stage_r[write_region_index_r][PAGE_LO_W-1:0] <= page_lo;
          REGION_LIMIT_HI: limit_stage_r[write_region_index_r][PAGE_W-1:PAGE_LO_W] <= page_hi;
          REGION_CTRL: begin
            regions_r[write_region_index_r].enable <= i_pwdata[0];
            regions_r[write_region_index_r].policy <= policy_e'(i_pwdata[5:4]);
            regions_r[write_region_index_r].base   <= write_base_staged;
            regions_r[write_region_index_r].limit  <= write_limit_staged;
          end
          default: ;
        endcase
      end
    end
  end

  // OUTPUTS
  assign o_write       = write_region_r;
  assign o_commit      = write_region_r && write_region_word_r == REGION_CTRL;
  assign o_write_index = write_region_index_r;
  assign o_regions     = regions_r;

endmodule
