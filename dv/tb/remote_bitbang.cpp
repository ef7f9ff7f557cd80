// ============================================================================
// remote_bitbang.cpp : OpenOCD remote_bitbang server on the loopback address
// ============================================================================
#include "remote_bitbang.h"

#include <arpa/inet.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <sys/socket.h>
#include <unistd.h>

#include <cerrno>
#include <cstring>

#include "jtag_driver.h"
#include "tb.h"

namespace {

constexpr int kPollMs = 50;

std::string errno_text(const char* what) { return std::string(what) + ": " + std::strerror(errno); }

}  // namespace

RemoteBitbang::RemoteBitbang(Tb& tb, JtagDriver& jtag, uint64_t step_ps)
    : tb_(tb), jtag_(jtag), step_ps_(step_ps) {}

RemoteBitbang::~RemoteBitbang() { close_fds(); }

void RemoteBitbang::close_fds() {
    if (client_fd_ >= 0) ::close(client_fd_);
    if (listen_fd_ >= 0) ::close(listen_fd_);
    client_fd_ = listen_fd_ = -1;
}

// ============================================================================
// Socket
// ============================================================================
int RemoteBitbang::listen(uint16_t port) {
    listen_fd_ = ::socket(AF_INET, SOCK_STREAM | SOCK_CLOEXEC, 0);
    if (listen_fd_ < 0) {
        error_ = errno_text("socket");
        return -1;
    }
    int one = 1;
    ::setsockopt(listen_fd_, SOL_SOCKET, SO_REUSEADDR, &one, sizeof one);

    sockaddr_in addr{};
    addr.sin_family = AF_INET;
    addr.sin_port = htons(port);
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    if (::bind(listen_fd_, reinterpret_cast<sockaddr*>(&addr), sizeof addr) < 0) {
        error_ = errno_text("bind");
        close_fds();
        return -1;
    }
    if (::listen(listen_fd_, 1) < 0) {
        error_ = errno_text("listen");
        close_fds();
        return -1;
    }
    socklen_t len = sizeof addr;
    if (::getsockname(listen_fd_, reinterpret_cast<sockaddr*>(&addr), &len) < 0) {
        error_ = errno_text("getsockname");
        close_fds();
        return -1;
    }
    return ntohs(addr.sin_port);
}

bool RemoteBitbang::send_all(const std::string& data) {
    size_t sent = 0;
    while (sent < data.size()) {
        ssize_t n = ::send(client_fd_, data.data() + sent, data.size() - sent, MSG_NOSIGNAL);
        if (n < 0) {
            if (errno == EINTR) continue;
            error_ = errno_text("send");
            return false;
        }
        sent += size_t(n);
    }
    return true;
}

// ============================================================================
// Protocol
// ============================================================================
bool RemoteBitbang::handle(char c, std::string& reply) {
    ++counts_.bytes;
    if (c >= '0' && c <= '7') {
        const int v = c - '0';
        const bool tck = v & 4, tms = v & 2, tdi = v & 1;
        if (tck && !tck_) ++counts_.tck_rises;
        tck_ = tck;
        ++counts_.writes;
        jtag_.queue_pins(tck, tms, tdi, step_ps_);
        jtag_.flush();
        return true;
    }
    if (c >= 'r' && c <= 'u') {
        const int v = c - 'r';
        const bool trst = v & 2, srst = v & 1;
        ++counts_.resets;
        jtag_.queue_stop(step_ps_);
        jtag_.queue_trst_level(!trst);
        jtag_.flush();
        tb_.set_rst_n(!srst);
        return true;
    }
    switch (c) {
        case 'R':
            ++counts_.reads;
            reply += jtag_.tdo() ? '1' : '0';
            return true;
        case 'B':
        case 'b':
            ++counts_.blinks;
            return true;
        case 'Q':
            quit_ = true;
            return true;
        default:
            error_ = "unknown remote_bitbang character 0x" + std::to_string(int(uint8_t(c)));
            return false;
    }
}

bool RemoteBitbang::serve(std::chrono::steady_clock::time_point deadline, const std::function<bool()>& hook) {
    if (listen_fd_ < 0) {
        error_ = "serve without a listening socket";
        return false;
    }

    // connection
    while (client_fd_ < 0) {
        if (std::chrono::steady_clock::now() > deadline) {
            error_ = "no client connected before the deadline";
            return false;
        }
        if (!hook()) {
            error_ = "stopped before a client connected";
            return false;
        }
        pollfd p{listen_fd_, POLLIN, 0};
        if (::poll(&p, 1, kPollMs) > 0) {
            client_fd_ = ::accept4(listen_fd_, nullptr, nullptr, SOCK_CLOEXEC);
            if (client_fd_ < 0 && errno != EINTR) {
                error_ = errno_text("accept");
                return false;
            }
        }
    }
    int one = 1;
    ::setsockopt(client_fd_, IPPROTO_TCP, TCP_NODELAY, &one, sizeof one);

    // requests
    char buffer[4096];
    std::string reply;
    for (;;) {
        if (std::chrono::steady_clock::now() > deadline) {
            error_ = "time-out while serving the client";
            return false;
        }
        pollfd p{client_fd_, POLLIN, 0};
        int ready = ::poll(&p, 1, kPollMs);
        if (ready < 0 && errno != EINTR) {
            error_ = errno_text("poll");
            return false;
        }
        // the hook only runs when nothing is waiting, so a client that sent
        // 'Q' and exited is still read to the end
        if (ready <= 0) {
            if (!hook()) {
                error_ = "stopped while serving the client";
                return false;
            }
            continue;
        }

        ssize_t n = ::recv(client_fd_, buffer, sizeof buffer, 0);
        if (n < 0) {
            if (errno == EINTR) continue;
            error_ = errno_text("recv");
            return false;
        }
        if (n == 0) return true;

        for (ssize_t i = 0; i < n; ++i) {
            if (!handle(buffer[i], reply)) return false;
            if (quit_) return send_all(reply);
        }
        if (!reply.empty()) {
            if (!send_all(reply)) return false;
            reply.clear();
        }
    }
}
