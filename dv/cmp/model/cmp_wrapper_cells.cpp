#include "cmp_wrapper_cells.h"

namespace cmp {

std::vector<mlg::WbrCell> wbr_cells() {
  struct Port {
    const char* name;
    int width;
    bool input;
  };
  const Port ports[] = {
      {"til_tdata", 32, true},   {"til_tuser", 1, true},    {"til_tlast", 1, true},   {"til_tvalid", 1, true},
      {"til_tready", 1, false},  {"pkt_tdata", 32, false},  {"pkt_tuser", 1, false},  {"pkt_tlast", 1, false},
      {"pkt_tvalid", 1, false},  {"pkt_tready", 1, true},   {"apb_paddr", 12, true},  {"apb_psel", 1, true},
      {"apb_penable", 1, true},  {"apb_pwrite", 1, true},   {"apb_pwdata", 32, true}, {"apb_pstrb", 4, true},
      {"apb_pprot", 3, true},    {"apb_prdata", 32, false}, {"apb_pready", 1, false}, {"apb_pslverr", 1, false},
      {"irq_error", 1, false},   {"irq_event", 1, false},
  };
  std::vector<mlg::WbrCell> cells;
  for (bool inputs : {true, false})
    for (const Port& p : ports)
      if (p.input == inputs)
        for (int b = 0; b < p.width; ++b) cells.push_back({p.name, b, p.input});
  return cells;
}

}  // namespace cmp
