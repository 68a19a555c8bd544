// Reference model adapter

#ifndef TB_MODEL_H
#define TB_MODEL_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>

#include "ol_model.h"

namespace tb {

// Calls the reference model when it is linked in (OL_HAVE_MODEL), else reports that it is absent
class ModelCheck {
 public:
  explicit ModelCheck(uint64_t reset_pc);
  ~ModelCheck();

  bool available() const;
  void reset(uint64_t reset_pc);
  bool step(uint64_t cycle, const ol::Inputs& inputs, const ol::Trace& trace);
  std::string error() const;
  void set_memory(std::function<bool(uint64_t pc, uint16_t* parcel)> read_parcel);
  void set_fault_free(bool fault_free);
  void set_verbose(bool verbose);
  void set_checks(uint32_t groups);
  std::string summary() const;
  ol::Stats stats() const;
  bool training_waits(uint64_t cycle, uint64_t cycles) const;
  uint64_t loop_entry_changes() const;
  uint64_t last_lock_cycle() const;
  int loop_valid_entries() const;
  uint64_t capture_start() const;
  bool captured(uint8_t id) const;

 private:
#ifdef OL_HAVE_MODEL
  std::unique_ptr<ol::OlModel> model_;
#endif
};

}  // namespace tb

#endif  // TB_MODEL_H
