// Reference model adapter

#include "tb_model.h"

#include <sstream>

namespace tb {

#ifdef OL_HAVE_MODEL

ModelCheck::ModelCheck(uint64_t reset_pc) : model_(new ol::OlModel(reset_pc)) {}
ModelCheck::~ModelCheck() = default;
bool ModelCheck::available() const { return true; }
void ModelCheck::reset(uint64_t reset_pc) { model_->reset(reset_pc); }

bool ModelCheck::step(uint64_t cycle, const ol::Inputs& inputs, const ol::Trace& trace) {
  return model_->step(cycle, inputs, trace);
}

std::string ModelCheck::error() const { return model_->error(); }

void ModelCheck::set_memory(std::function<bool(uint64_t pc, uint16_t* parcel)> read_parcel) {
  model_->set_memory(std::move(read_parcel));
}

void ModelCheck::set_fault_free(bool fault_free) { model_->set_fault_free(fault_free); }

void ModelCheck::set_verbose(bool verbose) { model_->set_verbose(verbose); }

void ModelCheck::set_checks(uint32_t groups) { model_->set_checks(groups); }

std::string ModelCheck::summary() const {
  const ol::Stats& stats = model_->stats();
  std::ostringstream text;
  text << "s1 " << stats.s1_checks << ", final " << stats.final_checks << ", flush "
       << stats.flush_checks << " (backend " << stats.backend_flushes << ", decode "
       << stats.decode_flushes << ", s3 " << stats.s3_overrides << "), updates "
       << stats.update_checks << " (dropped " << stats.update_drops << "), btb writes "
       << stats.btb_write_checks << ", bimodal writes " << stats.bim_write_checks << ", retires "
       << stats.retires << ", tagged writes " << stats.tage_write_checks << ", corrector writes "
       << stats.sc_write_checks << ", indirect writes " << stats.itt_write_checks
       << ", silent completions " << stats.silent_writes;
  return text.str();
}

ol::Stats ModelCheck::stats() const { return model_->stats(); }

bool ModelCheck::training_waits(uint64_t cycle, uint64_t cycles) const {
  return model_->training_waits(cycle, cycles);
}

uint64_t ModelCheck::loop_entry_changes() const { return model_->stats().loop_entry_changes; }
uint64_t ModelCheck::last_lock_cycle() const { return model_->stats().last_lock_cycle; }
int ModelCheck::loop_valid_entries() const { return model_->loop_valid_entries(); }
uint64_t ModelCheck::capture_start() const { return model_->capture_start(); }
bool ModelCheck::captured(uint8_t id) const { return model_->captured(id); }

#else

// The model sources are not built yet, so every run that needs it fails
ModelCheck::ModelCheck(uint64_t) {}
ModelCheck::~ModelCheck() = default;
bool ModelCheck::available() const { return false; }
void ModelCheck::reset(uint64_t) {}
bool ModelCheck::step(uint64_t, const ol::Inputs&, const ol::Trace&) { return true; }
std::string ModelCheck::error() const { return "reference model not built"; }
void ModelCheck::set_memory(std::function<bool(uint64_t pc, uint16_t* parcel)>) {}
void ModelCheck::set_fault_free(bool) {}
void ModelCheck::set_verbose(bool) {}
void ModelCheck::set_checks(uint32_t) {}
std::string ModelCheck::summary() const { return "reference model not built"; }
ol::Stats ModelCheck::stats() const { return ol::Stats(); }
bool ModelCheck::training_waits(uint64_t, uint64_t) const { return false; }
uint64_t ModelCheck::loop_entry_changes() const { return 0; }
uint64_t ModelCheck::last_lock_cycle() const { return 0; }
int ModelCheck::loop_valid_entries() const { return 0; }
uint64_t ModelCheck::capture_start() const { return 0; }
bool ModelCheck::captured(uint8_t) const { return false; }

#endif

}  // namespace tb
