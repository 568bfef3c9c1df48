interface ykp_ul_fetch_if;
  import ykp_ul_pkg::*;

  // read request of the host, answered into its own buffer
  logic req_valid;
  logic req_ready;
  addr_t req_addr;
  logic [FetchBeatsW-1:0] req_beats;
  cell_t req_cell;

  logic rsp_valid;
  beat_t rsp_data;
  logic rsp_error;
  logic rsp_last;
  cell_t rsp_cell;

  modport host(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      output req_cell,
      input rsp_valid,
      input rsp_data,
      input rsp_error,
      input rsp_last,
      input rsp_cell
  );
  modport rd(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      input req_cell,
      output rsp_valid,
      output rsp_data,
      output rsp_error,
      output rsp_last,
      output rsp_cell
  );
endinterface
