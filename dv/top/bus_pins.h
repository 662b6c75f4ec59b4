#pragma once

#include <cstdint>

namespace rpk {

// AXI4 master outputs of the engine, as seen by the memory
struct AxiRequest {
  bool awvalid = false;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awid = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  bool wvalid = false;
  uint8_t wdata[16] = {};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arid = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

// memory outputs towards the engine
struct AxiResponse {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  uint8_t bid = 0;
  bool arready = false;
  bool rvalid = false;
  uint8_t rdata[16] = {};
  uint8_t rresp = 0;
  bool rlast = false;
  uint8_t rid = 0;
};

struct AxilRequest {
  bool awvalid = false;
  uint16_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint16_t araddr = 0;
  bool rready = false;
};

struct AxilResponse {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
};

constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlvErr = 2;
constexpr uint8_t kRespDecErr = 3;

}  // namespace rpk
