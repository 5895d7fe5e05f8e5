#include "rtr_packets.h"

namespace rtr {

std::vector<uint32_t> make_packet(std::mt19937_64& rng, int input, uint32_t serial, uint16_t apid, int length) {
  std::vector<uint32_t> words(static_cast<size_t>(length));
  words[0] = (static_cast<uint32_t>(rng() & 3) << 27) | (uint32_t{apid & 0x7FFu} << 16) |
             (static_cast<uint32_t>(input & 3) << 14) | (serial & 0x3FFF);
  if (length > 1) words[1] = (length_field(length) << 16) | static_cast<uint32_t>(rng() & 0xFFFF);
  for (int k = 2; k < length; ++k) words[k] = static_cast<uint32_t>(rng());
  return words;
}

std::vector<Word> framed(const std::vector<uint32_t>& words) {
  std::vector<Word> v;
  for (size_t k = 0; k < words.size(); ++k) v.push_back({words[k], k == 0, k + 1 == words.size()});
  return v;
}

std::vector<mlg::WbrCell> wbr_cells(int inputs, int outputs) {
  struct Port {
    const char* name;
    int width;
    bool input;
  };
  const int n = inputs, m = outputs;
  const Port ports[] = {
      {"rin_tdata", 32 * n, true},   {"rin_tuser", n, true},       {"rin_tlast", n, true},
      {"rin_tvalid", n, true},       {"rin_tready", n, false},     {"rout_tdata", 32 * m, false},
      {"rout_tuser", 2 * m, false},  {"rout_tlast", m, false},     {"rout_tvalid", m, false},
      {"rout_tready", m, true},      {"apb_paddr", 12, true},      {"apb_psel", 1, true},
      {"apb_penable", 1, true},      {"apb_pwrite", 1, true},      {"apb_pwdata", 32, true},
      {"apb_pstrb", 4, true},        {"apb_pprot", 3, true},       {"apb_prdata", 32, false},
      {"apb_pready", 1, false},      {"apb_pslverr", 1, false},    {"irq_error", 1, false},
      {"irq_event", 1, false},
  };
  std::vector<mlg::WbrCell> cells;
  for (bool in : {true, false})
    for (const Port& p : ports)
      if (p.input == in)
        for (int b = 0; b < p.width; ++b) cells.push_back({p.name, b, p.input});
  return cells;
}

}  // namespace rtr
