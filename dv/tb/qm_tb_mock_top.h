// =============================================================================
// qm_tb_mock_top.h : port-compatible stand-in for the Verilated qm_top
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>

namespace qm {

// Same indexing as VlWide: 32-bit words, least significant first
template <size_t Words>
struct MockWide {
  uint32_t word[Words] = {};
  uint32_t &operator[](size_t index) { return word[index]; }
  const uint32_t &operator[](size_t index) const { return word[index]; }
};

struct MockTop {
  // Clock, reset, strap
  uint8_t  clk        = 0;
  uint8_t  rst_n      = 0;
  uint8_t  strap_inst = 0;

  // Triangle input
  uint8_t        s_tri_tvalid = 0;
  uint8_t        s_tri_tready = 0;
  MockWide<8>    s_tri_tdata;
  uint8_t        s_tri_tuser  = 0;
  uint8_t        s_tri_tlast  = 0;

  // Quad dispatch and return
  uint8_t        m_quad_tvalid = 0;
  uint8_t        m_quad_tready = 0;
  MockWide<3>    m_quad_tdata;
  uint8_t        s_ret_tvalid  = 0;
  uint8_t        s_ret_tready  = 0;
  MockWide<12>   s_ret_tdata;

  // AXI4 master
  uint8_t        m_axi_arvalid = 0;
  uint8_t        m_axi_arready = 0;
  uint64_t       m_axi_araddr  = 0;
  uint8_t        m_axi_arlen   = 0;
  uint8_t        m_axi_arsize  = 0;
  uint8_t        m_axi_arburst = 0;
  uint8_t        m_axi_arid    = 0;
  uint8_t        m_axi_rvalid  = 0;
  uint8_t        m_axi_rready  = 0;
  MockWide<8>    m_axi_rdata;
  uint8_t        m_axi_rresp   = 0;
  uint8_t        m_axi_rlast   = 0;
  uint8_t        m_axi_rid     = 0;
  uint8_t        m_axi_awvalid = 0;
  uint8_t        m_axi_awready = 0;
  uint64_t       m_axi_awaddr  = 0;
  uint8_t        m_axi_awlen   = 0;
  uint8_t        m_axi_awsize  = 0;
  uint8_t        m_axi_awburst = 0;
  uint8_t        m_axi_awid    = 0;
  uint8_t        m_axi_wvalid  = 0;
  uint8_t        m_axi_wready  = 0;
  MockWide<8>    m_axi_wdata;
  uint32_t       m_axi_wstrb   = 0;
  uint8_t        m_axi_wlast   = 0;
  uint8_t        m_axi_bvalid  = 0;
  uint8_t        m_axi_bready  = 0;
  uint8_t        m_axi_bresp   = 0;
  uint8_t        m_axi_bid     = 0;

  // APB slave and interrupt
  uint8_t        psel    = 0;
  uint8_t        penable = 0;
  uint8_t        pwrite  = 0;
  uint16_t       paddr   = 0;
  uint32_t       pwdata  = 0;
  uint32_t       prdata  = 0;
  uint8_t        pready  = 0;
  uint8_t        pslverr = 0;
  uint8_t        irq     = 0;

  // Sideband
  MockWide<3>    sb_out;
  MockWide<10>   sb_in;

  // An idle block: every ready low, nothing valid
  void eval() {}
  void final() {}
};

}  // namespace qm
