// -----------------------------------------------------------------------------
// dma.cpp : DMA channel registers and transfers
// -----------------------------------------------------------------------------

#include <cstdio>

#include "model.h"

namespace mvd {

bool Model::dma_apb_write(uint32_t offset, uint32_t value, bool before_run,
                          std::string &problem) {
  (void)value;
  (void)before_run;
  char text[80];
  std::snprintf(text, sizeof text, "APB write 0x%03x: the DMA registers are not modelled", offset);
  problem = text;
  return false;
}

bool Model::dma_csr(uint32_t number) const { return number >= 0x100 && number < 0x200; }

uint32_t Model::dma_csr_read(uint32_t number) {
  (void)number;
  return 0;
}

void Model::dma_csr_write(uint32_t number, uint32_t value) {
  (void)number;
  (void)value;
}

void Model::dma_cycle() {}

void Model::dma_finish() {}

}  // namespace mvd
