// ============================================================================
// remote_bitbang.h : OpenOCD remote_bitbang server on the loopback address
// ============================================================================
#ifndef SMB_REMOTE_BITBANG_H
#define SMB_REMOTE_BITBANG_H

#include <chrono>
#include <cstdint>
#include <functional>
#include <string>

class Tb;
class JtagDriver;

// Each pin write from the client is applied step_ps after the previous one,
// so a TCK cycle of two writes lasts 2 x step_ps of simulated time. The reset
// characters map TRST to trst_n and SRST to rst_n.
class RemoteBitbang {
 public:
    struct Counts {
        uint64_t bytes = 0;
        uint64_t writes = 0;
        uint64_t reads = 0;
        uint64_t resets = 0;
        uint64_t blinks = 0;
        uint64_t tck_rises = 0;
    };

    RemoteBitbang(Tb& tb, JtagDriver& jtag, uint64_t step_ps);
    ~RemoteBitbang();
    RemoteBitbang(const RemoteBitbang&) = delete;
    RemoteBitbang& operator=(const RemoteBitbang&) = delete;

    // binds 127.0.0.1, port 0 takes an ephemeral one; returns the port or -1
    int listen(uint16_t port = 0);

    // Serves one client until it sends 'Q' or closes the connection. `hook`
    // runs after every 50 ms without a request and ends the service when it
    // returns false.
    // Returns false on a time-out, a socket error, an unknown character or a
    // stop by the hook.
    bool serve(std::chrono::steady_clock::time_point deadline, const std::function<bool()>& hook);

    const Counts& counts() const { return counts_; }
    bool quit_seen() const { return quit_; }
    const std::string& error() const { return error_; }

 private:
    bool handle(char c, std::string& reply);
    bool send_all(const std::string& data);
    void close_fds();

    Tb& tb_;
    JtagDriver& jtag_;
    uint64_t step_ps_;
    int listen_fd_ = -1;
    int client_fd_ = -1;
    bool tck_ = false;
    bool quit_ = false;
    Counts counts_;
    std::string error_;
};

#endif
