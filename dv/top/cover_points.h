#ifndef HBL_DV_TOP_COVER_POINTS_H
#define HBL_DV_TOP_COVER_POINTS_H

#include <cstdint>
#include <string>
#include <vector>

namespace hbl_model {
namespace xgtc {
struct DeliveredFrame;
struct FramePrediction;
struct OnuConfig;
struct UsPacketInputs;
}  // namespace xgtc
}  // namespace hbl_model

// Counted cover points of the harness. A checker calls hit() where it has
// seen the event, and the harness writes every bin with its count to the
// record beside the run's coverage data (+verilator+coverage+file+NAME.dat
// gives NAME.bins). A run without coverage data writes no record.
namespace cover {

void hit(const std::string& bin, uint64_t times = 1);
uint64_t count(const std::string& bin);

// path of the record for the run's arguments, empty when there is none
std::string record_path(const std::vector<std::string>& args);
// writes "bin count" lines after a header naming the test; false on error
bool write_record(const std::string& path, const std::string& test);

// Framing sublayer counts of the hbl_onu harness. A frame is counted once
// the model has predicted it, from the delivered bytes and the prediction
// that the scoreboards check, a response as it crosses the link between the
// two blocks, and a packet once its predicted words are compared.
void onu_frame(const hbl_model::xgtc::DeliveredFrame& delivered, const hbl_model::xgtc::FramePrediction& prediction,
               const hbl_model::xgtc::OnuConfig& config, unsigned ploam_held);
void onu_response(uint32_t rsp);
void onu_packet(const hbl_model::xgtc::UsPacketInputs& inputs, unsigned ploam_tx_depth);

}  // namespace cover

#endif
